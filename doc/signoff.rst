Layout and sign-off
===================

The whole bridge (``gva_bridge``) is synthesized, placed and routed in one piece on the ASAP7 platform of OpenROAD-flow-scripts at 1,876 ps (533 MHz). The synthesized netlist is proved equal to the RTL while the layout runs, and the routed netlist is then proved equal to the synthesized one, so that the two proofs together take the routed netlist to the RTL. The synthesized netlist is also simulated at gate level. ``make pnr`` runs the layout and both proofs, and ``make gates`` runs the gate-level tests. Neither is part of ``make check``, and both must pass before a release.

Running the layout
------------------

You need ``FLOW_HOME`` set to the ``flow`` folder of OpenROAD-flow-scripts. Then run:

.. code-block:: sh

   make pnr
   PNR_CORES=8 make pnr

The layout uses four cores unless ``PNR_CORES`` says otherwise, and the proof against the RTL takes two more beside it. On a machine shared with other jobs a run takes about 50 minutes (see Results). Everything is written below ``build/pnr``:

.. list-table:: Outputs of ``make pnr``
   :header-rows: 1
   :widths: 35 65

   * - Path
     - Contents
   * - ``build/pnr/synth``
     - the synthesized netlist of ``gva_bridge``, its log and the inner stages of synthesis that guide the proof against the RTL
   * - ``build/pnr/flow``
     - the work folder of the flow (``results``, ``reports``, ``logs`` and ``objects`` below ``asap7/gva_bridge/base``)
   * - ``build/pnr/layout.log``
     - the output of every layout step
   * - ``build/pnr/summary.txt``
     - the sign-off figures and the targets that were missed
   * - ``build/pnr/equiv_rtl``, ``build/pnr/equiv_rtl.log``
     - the reference written from the RTL, the job file and the log of the proof of the synthesized netlist
   * - ``build/pnr/equiv_routed``
     - the job file and the log of the proof of the routed netlist against the synthesized one

The settings of the flow are in ``syn/config.mk`` and the constraints in ``syn/gva.sdc``. The same constraints are used for synthesis. ``syn/signoff.tcl`` runs after the flow's final report. It writes the figures that the summary reads to ``6_signoff.rpt``, and to ``6_signoff_paths.rpt`` the five worst setup and hold paths of each corner and the five worst setup paths that end at an edge-triggered register.

What is checked
---------------

``make pnr`` fails unless every one of these holds:

.. list-table:: Sign-off targets
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Target
   * - routing
     - every signal net routed, and no DRC violation left by the detailed router
   * - setup
     - no negative slack at the slow corner (WC, 0.63 V, 100 C) or the fast corner (BC, 0.77 V, 25 C)
   * - hold
     - no negative slack at either corner
   * - equivalence
     - the synthesized netlist is proved equal to the RTL, and the routed netlist equal to the synthesized one, with the RAM and register-file macros compared at their pins

A report or a line that the summary expects and cannot find fails the run, and so does a proof that ends without an answer.

The slacks are rounded to 0.001 ps before they are compared with zero. A clock-gate latch whose enable arrives while the latch is open borrows time, and its D pin then has a slack of exactly zero, which the timer can leave a few attoseconds below zero. The borrowed time is checked at the end of the path that leaves the latch, by the clock-gating check. A slack of -0.001 ps or worse counts as missed.

Constraints
-----------

Every input except ``clk`` and every output has a maximum delay of 30 % of the period. The controllers are modelled by the library's DFFHQNx1 register: it drives every input and its data pin (0.62 fF) loads every output. The minimum input delay is its clock-to-output at the fast corner (32 ps), and the minimum output delay is minus its largest hold time (30 ps), both used at both corners (Clock and reset in the interface specification gives them as requirements on the controllers). The delays refer to a virtual clock (``clk_ports``) for the controllers' registers. During layout its latency follows the arrival of ``clk`` at the bridge's registers, because the controllers are clocked through a tree like the bridge's. The setup uncertainty is 50 ps and the hold uncertainty 20 ps.

Gated clocks come from the clock-gate wrapper, a latch and an AND gate, and from the library's integrated clock gates that synthesis puts in front of enable banks of 2 to 32 registers, so the clock-gating check (20 ps setup, 10 ps hold) is set for the whole design.

The only timing exception is a false path from ``rst_n``, which feeds nothing but the reset synchronizer. The synchronized reset is timed for recovery and removal at every register.

Macros
------

The RAM and register-file macros of the platform are placed as macros, with the platform's halo of 10 um, and their libraries are read at both corners. The register files have their pins on one edge (about 200 pins on M4), so the macro placer sets them back to back in pairs and leaves at least the halo in front of each pin edge. The platform has no layout for the macros, so the GDS merge accepts empty cells named ``fake*``. The macro libraries have one set of figures, which is used at both corners.

The RAM wrapper builds a 128-word register file from two rows of ``fakeregfile_64x64``. The M4 power straps of ``fakeregfile_128x64`` begin 48 nm from its pin edge, 24 nm past its pins, and the router left spacing faults and shorts at every pin edge of that macro (837 violations in a run with ten of them). The straps of ``fakeregfile_64x64`` begin 96 nm from the edge, and its pin edges route without a fault.

Equivalence
-----------

The proof against the RTL compares the synthesized netlist with a reference written from ``rtl/gva_bridge.f``. Registers are matched freely (``mode: replace``), so synthesis may keep a register as its complement, and the inner stages of synthesis, with the record of the clock gates that it put in, guide the search. An unknown value in the RTL must be matched whatever it holds. The rule against new pulses on clocks and resets is replaced by a check that the clocks of the netlist pass only through buffers and clock gates and its resets come only from the reset synchronizer, because the pulse rule stops at the synchronizer's register, which finds no partner of its own when registers are matched freely. Synthesis keeps macros whose outputs nothing reads (one column of the sealed-read walker's word file), because the reference keeps them.

On the RTL with the copy engine the proof against the RTL does not yet pass. On a netlist of 142,799 cells it gave no answer after 2,791 s, because no relation was found between the registers of the two designs, and 6,201 compare points stayed open, the first of them at the write-data pins of the copy engine's issue RAM. The units that the engine touches are proved equal alone, each within a minute: ``gva_copy`` in 11 s, ``gva_read_dir`` in 8 s and its sealed build in 33 s. The inbound read path with the top level's constant inputs, alone and with a RAM written from its copy-engine output, is proved too, so the open points come from the whole design and not from one unit. A proof that also names the reset (``rst_n`` low for three clocks) was stopped without an answer after 1,680 s on the netlist above and after 2,760 s on a later RTL (142,961 cells), and one that also reads the clock gates that synthesis adds as enables gave no answer within its limit of 1,800 s. On the current RTL (143,593 cells) the proof gave no answer after 1,859 s, with 1,767 registers without a partner.

The proof of the routed netlist against the synthesized one matches registers one to one, so it needs the layout to keep every register of the netlist under its name, which it does. Buffers, cell sizes, hold buffers and the clock tree are what differ.

Gate-level tests
----------------

``make gates`` synthesizes ``gva_bridge`` into ``build/gates`` and runs the tests of ``dv/gate/tests.list`` on that netlist, with the platform's cell models (their timing blocks off) and the project's macro models:

.. list-table:: Gate-level tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``gate_smoke``, ``gate_sealed_out``, ``gate_sealed_in``
     - the top-level tests ``smoke``, ``sealed_out`` and ``sealed_in`` of ``tb_gva_bridge``, with the file list ``dv/gate/tb.f`` in place of the RTL
   * - ``gate_reset``
     - ``tb_gva_gate_reset``: every register starts unknown, and the data inputs are unknown while their valid is low. In the last cycle of reset and in each of 200 cycles after it, the RX ready, TX valid, interrupt valid and the four credit releases of both sides and the key port's ready must be known.

The netlist that the tests read is named by ``GATE_NETLIST``, so the same file lists run the routed netlist too.

Results
-------

``make pnr`` fails on the current RTL, which synthesizes to 143,595 cells, above the area requirement, and whose proof against the RTL gives no answer. The layout routes every net without a router violation and meets setup and hold at both corners with the port constraints above. The run took 2,795 s with ``PNR_CORES=4``: synthesis, 2,738 s for the layout, 10 s for the proof of the routed netlist after it, and the proof against the RTL, which ran beside the layout and ended without an answer after 2,222 s. A gate-level run, other simulations and the CI run shared the machine.

.. list-table:: Layout figures of ``make pnr``
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - cells after synthesis for layout, macros not counted
     - 143,595, of them 23,041 flip-flops
   * - macros
     - 225
   * - cells after routing, macros, fill and taps not counted
     - 198,068, at 42.8 % utilization
   * - worst setup slack, WC and BC
     - 0.000 ps and 0.000 ps, at clock-gate latches that borrow time
   * - worst hold slack, WC and BC
     - +30.3 ps and +6.3 ps
   * - router DRC violations
     - 0
   * - unrouted nets
     - 0
   * - proof of the synthesized netlist against the RTL
     - no answer (exit 2) after 2,222 s: no relation was found between the registers of the two designs, and 1,668 registers have no partner
   * - proof of the routed netlist against the synthesized one
     - equivalent, 10 s, registers paired

The latches that borrow time at WC include those of the clock gates of the outbound completion buffer's job register and of the read paths' completion intakes. The worst setup slack at a flip-flop among the reported paths is +37.8 ps at WC, into the PD consumed count of tx_order(E).

The port clock follows the latency of the clock tree at the registers, so the port checks are somewhat pessimistic at each corner. The worst hold path at WC is a port path (``ectl_brg_tx_ready``, +30.3 ps), and the worst at BC ends in the inbound read path's tag table (+6.3 ps).

The four gate-level tests of ``make gates`` pass on the netlist of the current RTL (143,595 cells). No gate-level test of a spill and a fill descriptor exists.
