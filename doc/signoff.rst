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

The RAM and register-file macros of the platform are placed as macros, with a halo of 2 um, and their libraries are read at both corners. The platform has no layout for them, so the GDS merge accepts empty cells named ``fake*``. The macro libraries have one set of figures, which is used at both corners.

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

``make gates`` passes on the current RTL: the four tests pass on a netlist of 157,473 cells, in 13 minutes of wall time with the machine's load average near 80.

``make pnr`` has not yet passed. Its second run ended in detailed routing, and an earlier one was stopped during hold repair. The table gives the figures of the second run from the flow's own reports:

.. list-table:: Layout figures of the runs so far (``make pnr``)
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - cells after synthesis for layout, macros not counted
     - 157,473
   * - macros
     - 164 (4 fakeram7_64x256, 4 fakeram_256x128, 10 fakeregfile_128x64, 109 fakeregfile_32x46, 37 fakeregfile_64x64)
   * - die and core
     - 364.9 um square, core 129,983 um2 at a utilization target of 45 %
   * - clock tree at WC
     - 29,252 sinks, latency 320 to 613 ps, skew 293 ps
   * - cells after clock tree and hold repair, macros, fill and taps not counted
     - 222,763, of them 37,912 hold buffers and about 24,000 tie cells, at 49.3 % utilization
   * - worst setup slack after the clock tree, WC and BC
     - -452 ps and +25 ps
   * - worst hold slack after the clock tree, WC and BC
     - 0 ps at both
   * - worst setup slack after global routing, WC
     - -428 ps
   * - router DRC violations
     - 1,310, when the router gave up because the count no longer fell, with nets left unrouted, so the flow stopped there

Of the violations, 1,144 are on M4, and nearly all lie in one cluster (x from 290 to 330 um, y from 180 to 260 um) where the macro placer set five fakeregfile_128x64 macros of ``u_seal.u_read.u_keystream`` side by side, 2.2 um apart. Each has 212 pins on M4 along one 33.6 um edge, which face the next macro across that gap. A halo of 2 um leaves too little room for them, so the next run needs either wider gaps on the pin side of these macros or a lower utilization.

In that run the port clock had no latency, because the flow option meant to align it did not take effect (see ``tools/README.rst``). The hold buffers pad the inputs against the whole clock tree, and the worst setup path ends at ``brg_hctl_rx_ready``. The flow now aligns the port clock at every step, and a complete run with it has not been made. Besides the port paths, paths between registers fail setup at WC by up to 234 ps after the clock tree, in ``gva_aes_ctr`` (round stage 1 to 2), ``gva_cpl_buf`` (inbound read direction), ``gva_tx_order`` (enclave side) and the clock-gate enables of ``gva_svc`` (host side, -131 ps).

The equivalence check of the whole synthesized netlist (before layout) gave no answer within 1,800 s in ``mode: replace`` and within 2,400 s with registers paired, on a machine whose load average was between 50 and 90. Single units prove quickly: ``gva_xlate`` in 20 s and ``gva_ghash`` in 149 s. The routed netlist has not been checked.
