Layout and sign-off
===================

The whole bridge (``gva_bridge``) is synthesized, placed and routed in one piece on the ASAP7 platform of OpenROAD-flow-scripts at 1,876 ps (533 MHz). The routed netlist is then proved equal to the RTL, and the synthesized netlist is simulated at gate level. ``make pnr`` runs the layout and the equivalence check, and ``make gates`` runs the gate-level tests. Neither is part of ``make check``, and both must pass before a release.

Running the layout
------------------

You need ``FLOW_HOME`` set to the ``flow`` folder of OpenROAD-flow-scripts. Then run:

.. code-block:: sh

   make pnr
   PNR_CORES=8 make pnr

The layout uses four cores unless ``PNR_CORES`` says otherwise. On an idle machine it takes about five minutes per 150,000 cells, and much longer when other jobs share the machine (see Results). Everything is written below ``build/pnr``:

.. list-table:: Outputs of ``make pnr``
   :header-rows: 1
   :widths: 35 65

   * - Path
     - Contents
   * - ``build/pnr/synth``
     - the synthesized netlist of ``gva_bridge``, its log and the inner stages of synthesis that guide the equivalence check
   * - ``build/pnr/flow``
     - the work folder of the flow (``results``, ``reports``, ``logs`` and ``objects`` below ``asap7/gva_bridge/base``)
   * - ``build/pnr/layout.log``
     - the output of every layout step
   * - ``build/pnr/summary.txt``
     - the sign-off figures and the targets that were missed
   * - ``build/pnr/equiv``
     - the reference written from the RTL, the job file and the log of the equivalence check

The settings of the flow are in ``syn/config.mk`` and the constraints in ``syn/gva.sdc``. The same constraints are used for synthesis. ``syn/signoff.tcl`` runs after the flow's final report and writes the figures that the summary reads to ``6_signoff.rpt``, and the five worst setup and hold paths of each corner to ``6_signoff_paths.rpt``.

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
     - the routed netlist is proved equal to the RTL, with the RAM and register-file macros compared at their pins

A report or a line that the summary expects and cannot find fails the run, and so does an equivalence check that ends without an answer.

Constraints
-----------

Every input except ``clk`` and every output has a maximum delay of 30 % and a minimum delay of 5 % of the period. The delays refer to a virtual clock (``clk_ports``) for the controllers' registers. During layout its latency follows the arrival of ``clk`` at the bridge's registers, because the controllers are clocked through a tree like the bridge's. The setup uncertainty is 50 ps and the hold uncertainty 20 ps.

Every gated clock comes from the clock-gate wrapper, a latch and an AND gate, so the clock-gating check (20 ps setup, 10 ps hold) is set for the whole design.

The only timing exception is a false path from ``rst_n``, which feeds nothing but the reset synchronizer. The synchronized reset is timed for recovery and removal at every register.

Macros
------

The RAM and register-file macros of the platform are placed as macros, with the platform's halo of 10 um, and their libraries are read at both corners. The register files have their pins on one edge (about 200 pins on M4), so the macro placer sets them back to back in pairs and leaves at least the halo in front of each pin edge. The platform has no layout for the macros, so the GDS merge accepts empty cells named ``fake*``. The macro libraries have one set of figures, which is used at both corners.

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

The four gate-level tests pass on the netlist of the current RTL (139,002 cells), in 3.5 minutes of wall time with four jobs while a regression ran on the same machine. The netlist of that run is not the one of the layout run below, which used an earlier RTL.

``make pnr`` has not yet passed. Its latest run used the RTL of commit 474c931 with ``PNR_CORES=4`` and took 20.5 minutes (1 for synthesis, 19.5 for the layout) at a load average of 25 to 60. The router stopped with violations left, and the parasitic extraction of the final report then refused the layout because of the shorts among them. ``6_signoff.rpt`` was therefore not written, and the equivalence check did not run. The figures after detailed routing were read by running ``syn/signoff.tcl`` on ``5_2_route.odb`` by hand, with parasitics estimated from placement. The other figures come from the flow's reports and logs.

.. list-table:: Layout figures of the latest run (RTL 474c931)
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - cells after synthesis for layout, macros not counted
     - 141,186, of them 23,210 flip-flops
   * - macros
     - 186 (4 fakeram7_64x256, 4 fakeram_256x128, 10 fakeregfile_128x64, 123 fakeregfile_32x46, 45 fakeregfile_64x64)
   * - die and core
     - 387.7 um square, core 147,078 um2 at a utilization target of 40 %
   * - space in front of a macro pin edge
     - 10.0 um at the least
   * - clock tree at WC
     - 23,975 sinks, 1,873 clock buffers, latency 285 to 548 ps, which the port clock takes on
   * - hold buffers
     - 12,004 (7,315 after the clock tree, 4,684 after global routing, 5 before placement)
   * - cells after routing, macros, fill and taps not counted
     - 183,758, at 42.4 % utilization
   * - worst setup slack at WC, after the clock tree, after global routing and after detailed routing
     - -281 ps, -238 ps and -291 ps
   * - worst setup slack at BC after detailed routing
     - -0.000 ps
   * - worst hold slack after global routing
     - +2.2 ps (WC)
   * - worst hold slack after detailed routing, WC and BC
     - +28.9 ps and +4.9 ps
   * - worst hold slack of an input, WC and BC
     - +28.9 ps and +121 ps
   * - router DRC violations
     - 837
   * - unrouted nets
     - 0

The failing and the closest paths after detailed routing are:

.. list-table:: Worst paths after detailed routing
   :header-rows: 1
   :widths: 14 38 34 14

   * - Check
     - Start
     - End
     - Slack
   * - setup, WC
     - ``u_seal.u_inbound.u_intake.in_desc_q[20]``
     - output ``brg_hctl_rx_ready``
     - -291 ps
   * - setup, WC
     - input ``ectl_brg_tx_credit[112]``
     - ``u_read_outbound.u_np_track.u_request.sent_any_q[8]``
     - -15 ps
   * - setup, BC
     - input ``hctl_brg_status[23]``
     - clock-gate latch of ``u_read_outbound.u_np_track.u_tags.gen_issue_fields[10]``
     - -0.000 ps
   * - hold, WC
     - input ``kmgr_brg_key_context[1]``
     - ``u_keys.slot_valid_q[25]``
     - +28.9 ps
   * - hold, BC
     - ``u_aes.round_stage_q[5][3]``
     - ``u_aes.round_stage_q[6][3]``
     - +4.9 ps

The host RX ready is the only endpoint that fails after global routing. The ready is combinational from the descriptor register of the inbound intake of ``gva_seal`` (``seal_rxp_ready``) through ``gva_rx_route``, ``gva_xlate`` and ``gva_rx_decode`` to the port. After global routing that path takes about 1,200 ps from the register's clock pin, where the output delay leaves about 950 ps. It must be fixed in the RTL, for example with a skid buffer that cuts the ready chain. The credit input to the outbound ``np_track`` misses by 15 ps only with the placement estimates. The BC setup figure comes from the clock-gate latches of ``np_track``, whose enables borrow time from the open latch. The timing reports show these paths as met with a slack of 0.00, but the worst slack is slightly below zero, so the sign-off summary counts it as missed. The register paths that failed in the previous run (``gva_aes_ctr``, ``gva_cpl_buf``, ``gva_tx_order`` and the clock gates of ``gva_svc``) meet timing on this RTL.

The port clock now follows the clock tree, so the inputs no longer need the tree's delay in hold padding. The previous run, with an ideal port clock, inserted 37,912 hold buffers, against 12,004 here.

All 837 violations lie within 1 um of the pin edges of the ten fakeregfile_128x64 macros (eight in ``u_seal.u_read.u_keystream`` and one in each ``u_xlate_*.u_tables.u_word_ram``), and 774 of them are on M4. Most are spacing faults and shorts between the wire that reaches a pin and a power strap or obstruction of the macro. The wider halo gave these edges 10 um of room but did not clear them, because the fault sits at the edge itself. This macro has a pin on every third M4 track (144 nm apart), and its M4 power straps begin 48 nm from the edge, 24 nm past the pins. The fakeregfile_64x64 macros, whose straps begin 96 nm from the edge, route without a fault, although their pins are closer still (96 nm apart). The next run needs those ten arrays on another macro, for example two fakeregfile_64x64 each through the RAM wrapper, which is a change to the RTL.

The equivalence check of the whole synthesized netlist (before layout) gave no answer within 1,800 s with the registers left free and within 2,400 s with them paired, on an earlier RTL and a machine whose load average was between 50 and 90. Single units prove quickly: ``gva_xlate`` in 20 s and ``gva_ghash`` in 149 s. The routed netlist has not been checked.
