Layout and sign-off
===================

The design is laid out unit by unit on the ASAP7 platform of OpenROAD-flow-scripts at 1,876 ps (533 MHz). The whole design is 139,715 cells (``make synth``), past the 40,000 cells above which the requirements allow a layout at reduced sizes or unit by unit, and its netlist could not be proved equal to the RTL in one piece. ``gva_bridge`` itself only connects units and wires fields of its port structures, and the few gates between its ports and the units sit in ``gva_bridge_glue``, so the units of ``syn/layout_units.txt`` hold every cell of the design. Each is built as ``gva_bridge`` instantiates it: the units that the bridge uses twice with different parameters (``gva_rx_parse``, ``gva_xlate``, ``gva_tx_order`` and ``gva_svc`` for sides E and H, and ``gva_read_dir`` with and without sealed reads) are laid out twice. All sixteen layouts use one config (``syn/config.mk``) and one set of constraints (``syn/gva.sdc``), the same that synthesis uses. The full-size design is synthesized and timed whole by ``make synth``.

For each unit, ``make pnr`` synthesizes it, proves the synthesized netlist equal to the unit's RTL while the layout runs, lays it out, times the routed unit at each corner, checks the sign-off figures and proves the routed netlist equal to the synthesized one, so that the two proofs together take the routed netlist to the RTL. The synthesized netlist of the whole design is simulated at gate level by ``make gates``. Neither target is part of ``make check``, and both must pass before a release.

Running the layout
------------------

You need ``FLOW_HOME`` set to the ``flow`` folder of OpenROAD-flow-scripts. Then run:

.. code-block:: sh

   make pnr
   PNR_JOBS=2 PNR_CORES=4 make pnr
   PNR_ONLY='^(seal|copy)$' make pnr

Three units run at once with three cores each unless ``PNR_JOBS`` and ``PNR_CORES`` say otherwise, largest first. ``PNR_ONLY`` runs the units whose labels match, and a run that leaves out any unit fails. Everything is written below ``build/pnr``:

.. list-table:: Outputs of ``make pnr``
   :header-rows: 1
   :widths: 35 65

   * - Path
     - Contents
   * - ``build/pnr/summary.txt``
     - one line per unit: pass or what failed, the sign-off figures, and how the proof against the RTL was made
   * - ``build/pnr/units/LABEL.log``
     - the output of one unit's run
   * - ``build/pnr/units/LABEL/synth``
     - the synthesized netlist of the unit, its log and the inner stages of synthesis that guide the proof against the RTL
   * - ``build/pnr/units/LABEL/flow``
     - the work folder of the flow (``results``, ``reports``, ``logs`` and ``objects`` below ``asap7/LABEL/base``), with the reports of each corner
   * - ``build/pnr/units/LABEL/layout.log``, ``signoff_WC.log``, ``signoff_BC.log``
     - the output of every layout step and of the timing session of each corner
   * - ``build/pnr/units/LABEL/equiv_rtl``, ``equiv_rtl.log``
     - the reference written from the RTL, the job file and the log of the proof of the synthesized netlist (``equiv_rtl_reset`` when it was run again from reset)
   * - ``build/pnr/units/LABEL/equiv_routed``
     - the job file and the log of the proof of the routed netlist against the synthesized one

``syn/signoff.tcl`` runs after the flow's final report and writes the figures that do not depend on the corner to ``6_signoff.rpt``. ``syn/signoff_corner.tcl`` runs in a timing session of one corner and writes that corner's slacks to ``6_signoff_WC.rpt`` or ``6_signoff_BC.rpt``, and to ``6_signoff_paths_WC.rpt`` or ``_BC.rpt`` the five worst setup and hold paths of each path group and the five worst setup paths that end at an edge-triggered register.

What is checked
---------------

``make pnr`` first checks that ``gva_bridge`` instantiates each module as often as the unit list names it. It fails unless every unit meets every one of these:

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
     - the synthesized netlist is proved equal to the unit's RTL, and the routed netlist equal to the synthesized one, with the RAM and register-file macros compared at their pins

A report or a line that the summary expects and cannot find fails the unit, and so do a repeated line, a slack that is not finite or as large as a period (a corner with no timed path), a timing session that fails, and a proof that ends without an answer.

The slacks are rounded to 0.001 ps before they are compared with zero. A clock-gate latch whose enable arrives while the latch is open borrows time, and its D pin then has a slack of exactly zero, which the timer can leave a few attoseconds below zero. The borrowed time is checked at the end of the path that leaves the latch, by the clock-gating check. A slack of -0.001 ps or worse counts as missed.

Constraints
-----------

Every input except ``clk`` and every output has a maximum delay of 30 % of the period. The neighbours of each port are modelled by the library's DFFHQNx1 register: it drives every input and its data pin (0.62 fF) loads every output. The minimum input delay is its clock-to-output at the fast corner (32 ps), and the minimum output delay is minus its largest hold time (30 ps), both used at both corners (Clock and reset in the interface specification gives them as requirements on the controllers). The delays refer to a virtual clock (``clk_ports``) for the neighbours' registers. During layout its latency follows the arrival of ``clk`` at the unit's registers, because the neighbours are clocked through a tree like the unit's. The setup uncertainty is 50 ps and the hold uncertainty 20 ps.

A unit laid out alone sees each of its ports with these budgets, whether the port meets a controller of the bridge or another unit. Paths between units are therefore timed in the layouts only up to each unit's port, against the budget of 30 % of the period on the far side. ``make synth`` times the whole design in one piece with the same constraints (the estimate of its slack is in the README).

Each corner is timed alone at sign-off, with the port clock aligned to that corner's tree. Timed together, as in the flow's own steps, the port clock takes one latency that spans the trees of both corners, and each corner's ports are then also timed against the other corner's tree: the outputs at BC against the latest arrival at WC, and at WC against the earliest at BC. The repair steps of the flow see that joint latency, so they pad some port paths more than their own corner needs. The register-to-register slacks of both ways were compared on seven units and agree, except for two paths at BC through XOR2 cells whose fast-corner timing arc the joint session drops, where the corner alone is the worse by up to 2.5 ps. Both ways time the same endpoints with the same kinds of check.

The reset input has no timing exception. In each unit it comes from the register of the reset synchronizer in ``gva_bridge_glue``, so it is timed for recovery and removal at every register like a data input. In ``gva_bridge_glue`` and in the whole design, where it reaches only the synchronizer, it is timed the same way.

Gated clocks come from the clock-gate wrapper, a latch and an AND gate, and from the library's integrated clock gates that synthesis puts in front of enable banks of 2 to 32 registers, so the clock-gating check (20 ps setup, 10 ps hold) is set for every unit. There is no timing exception.

Floorplan and repair
--------------------

Each unit's core is sized for 30 % utilization, because at 40 % the hold repair of ``gva_seal``, which holds 137 macros, found its rows packed where it wanted to insert buffers and missed hold at BC. The pins take every track of M4 and M6 (horizontal) and M5 and M7 (vertical), because a unit laid out alone has many ports for its size, and the ports of a small unit need not fit on every second track of M4 and M5 around a die of its area. Hold repair may insert buffers up to the share of the cells that ``HOLD_BUFFER_PERCENT`` gives (100 %), and reaching it stops the layout. The platform bars every cell of under one unit of drive; its hold buffers (``HB1xp67`` to ``HB4xp67``) are allowed back, so that a hold path takes one slow buffer where it would take several of the smallest ordinary buffers. With them barred, hold repair of ``gva_rx_parse`` (side H) reached the limit. Timing repair keeps the logic and pin order of synthesis (``SKIP_PIN_SWAP``), so that the routed netlist stays close to the synthesized one. Hold repair aims 10 ps above zero (``HOLD_SLACK_MARGIN``).

Macros
------

The RAM and register-file macros of the platform are placed as macros, with the platform's halo of 10 um, and their libraries are read at both corners. The register files have their pins on one edge (about 200 pins on M4), so the macro placer sets them back to back in pairs and leaves at least the halo in front of each pin edge. The platform has no layout for the macros, so the GDS merge accepts empty cells named ``fake*``. The macro libraries have one set of figures, which is used at both corners.

The RAM wrapper builds a 128-word register file from two rows of ``fakeregfile_64x64``. The M4 power straps of ``fakeregfile_128x64`` begin 48 nm from its pin edge, 24 nm past its pins, and the router left spacing faults and shorts at every pin edge of that macro (837 violations in a run with ten of them). The straps of ``fakeregfile_64x64`` begin 96 nm from the edge, and its pin edges route without a fault.

Equivalence
-----------

The proof against the RTL compares each unit's synthesized netlist with a reference written from the unit's sources and parameters. Registers are matched freely (``mode: replace``), so synthesis may keep a register as its complement, and the inner stages of synthesis, with the record of the clock gates that it put in, guide the search. An unknown value in the RTL must be matched whatever it holds. The rule against new pulses on clocks and resets is replaced by a check that the clocks of the netlist pass only through buffers and clock gates and its resets come only from the reset input, because the pulse rule stops at the synchronizer's register, which finds no partner of its own when registers are matched freely. Synthesis keeps macros whose outputs nothing reads (one column of the sealed-read walker's word file), because the reference keeps them.

The proof first lets both designs start in any state that serves. Where it gives no answer that way, it is run again from reset, with ``rst_n`` low for the first three clocks, as every use of the design begins; the summary names the units proved that way. The whole design in one piece gave no answer either way: no relation was found between the registers of the two designs, with about 1,700 registers without a partner, after up to 2,791 s.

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

The netlist that the tests read is named by ``GATE_NETLIST``.

Results
-------

``make pnr`` passes on the current RTL. All 16 units were laid out, timed and proved in one run of 700 s on 8 cores (three units at once with three cores each), with synthesis and simulations running beside it. Every unit routes every net with no router DRC violation, meets setup and hold at both corners, and has its routed netlist proved equal to its synthesized one, and its synthesized netlist to its RTL. Cells are counted after routing, with hold buffers, clock tree and port buffers, and without macros, fill and taps; synthesis gives 139,715 cells for the whole design. A setup slack of 0.000 ps is that of a clock-gate latch that borrows time.

.. list-table:: Layout figures of ``make pnr``, one row per unit
   :header-rows: 1
   :widths: 18 18 9 7 10 10 10 10 8

   * - Label
     - Top
     - Cells after routing
     - Macros
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Proof against the RTL
   * - ``aes_ctr``
     - ``gva_aes_ctr``
     - 48,002
     - 0
     - +148.6
     - +47.8
     - +441.1
     - +9.0
     - any start state
   * - ``seal``
     - ``gva_seal``
     - 48,914
     - 137
     - 0.000
     - +41.2
     - +57.2
     - +8.6
     - any start state
   * - ``ghash``
     - ``gva_ghash``
     - 21,819
     - 0
     - +76.4
     - +66.4
     - +469.6
     - +19.2
     - any start state
   * - ``read_outbound``
     - ``gva_read_dir``
     - 23,523
     - 18
     - 0.000
     - +49.1
     - 0.000
     - +6.6
     - any start state
   * - ``read_inbound``
     - ``gva_read_dir``
     - 15,515
     - 13
     - 0.000
     - +53.7
     - 0.000
     - +3.1
     - any start state
   * - ``copy``
     - ``gva_copy``
     - 12,245
     - 4
     - +38.4
     - +55.1
     - +445.3
     - +15.0
     - any start state
   * - ``svc_enclave``
     - ``gva_svc``
     - 9,801
     - 7
     - 0.000
     - +46.6
     - +7.9
     - +8.1
     - from reset
   * - ``svc_host``
     - ``gva_svc``
     - 6,866
     - 7
     - 0.000
     - +51.4
     - +11.5
     - +9.6
     - any start state
   * - ``tx_order_enclave``
     - ``gva_tx_order``
     - 8,481
     - 5
     - 0.000
     - +52.0
     - +98.8
     - +10.3
     - any start state
   * - ``tx_order_host``
     - ``gva_tx_order``
     - 8,036
     - 5
     - +25.6
     - +47.9
     - +192.3
     - +9.9
     - any start state
   * - ``keys``
     - ``gva_keys``
     - 8,064
     - 15
     - +57.0
     - +53.3
     - +199.5
     - +12.6
     - any start state
   * - ``xlate_enclave``
     - ``gva_xlate``
     - 5,677
     - 3
     - 0.000
     - +46.9
     - +150.7
     - +8.8
     - any start state
   * - ``xlate_host``
     - ``gva_xlate``
     - 6,180
     - 3
     - +23.3
     - +44.0
     - +183.9
     - +10.4
     - any start state
   * - ``rx_parse_enclave``
     - ``gva_rx_parse``
     - 7,902
     - 4
     - 0.000
     - +48.7
     - 0.000
     - +7.4
     - any start state
   * - ``rx_parse_host``
     - ``gva_rx_parse``
     - 7,880
     - 4
     - 0.000
     - +53.5
     - 0.000
     - +11.0
     - any start state
   * - ``glue``
     - ``gva_bridge_glue``
     - 127
     - 0
     - +356.1
     - +35.8
     - +534.8
     - +11.5
     - any start state

Among the reported setup paths that end at a flip-flop, the worst is +7.2 ps at WC, in the outbound read path (``read_outbound``). The worst hold slack at BC is +3.1 ps, in the inbound read path, and at WC +35.8 ps, in ``gva_bridge_glue``. ``gva_svc`` of side E gave no answer to the proof with free start states (exit 2 after 99 s) and was proved from reset in 96 s.

The four gate-level tests of ``make gates`` pass on the synthesized netlist of the current RTL (139,715 cells, at effort 3). No gate-level test of a spill and a fill descriptor exists.
