Formal proofs
=============

Two ordering and completion properties of the plain path are checked with SymbiYosys on the unit RTL. Each proof has a harness in ``dv/formal`` that drives the unit's inputs with free values under the interface rules, and each property is also written as concurrent SVA in a checker in ``dv/sva``, so that the simulator checks it in the unit and top-level testbenches too.

Running the proofs
------------------

You run every proof with ``make formal``, which calls ``dv/formal/run.sh`` with ``build/formal`` as its output folder. The script runs each ``.sby`` file in turn, prints its result and run time, and keeps the log of each proof next to its work folder. It fails unless every proof reports PASS, so a counterexample, a time-out or an undecided engine fails the run. A counterexample trace is left in ``build/formal/<proof>/engine_0/trace.vcd``.

Each proof runs abc pdr with a time limit of 1,200 s, after which sby reports TIMEOUT and the run fails. The current results are in the table. Depths are solver steps (see below).

=========================  ===================  ======================================================
Proof                      Unit                 Result
=========================  ===================  ======================================================
``gva_tx_order_order``     ``gva_tx_order``     FAIL: ``irq_after_posted_a`` at step 15
``gva_read_dir_final``     ``gva_read_dir``     FAIL: ``nothing_after_final_a`` at step 27
=========================  ===================  ======================================================

Without the failing check, the three other TX checks have no counterexample within 24 steps, and abc pdr had not closed them after five minutes. ``completion_needs_request_a`` has no counterexample within 26 steps. Neither property is proven by induction yet, so both are bounded results until the failures are fixed and abc pdr converges.

Both units gate clocks through ``gva_clock_gate``, so the proofs run with ``multiclock on``. The harness toggles the clock on every solver step and makes every check in the low half of the cycle, where the values are those that the next rising edge samples. A bounded depth of ``n`` steps is therefore ``n/2`` clock cycles, and reset is held for the first three steps.

TX ordering
-----------

The property is the one of the Ordering section of the interface specification. A read, a completion or an interrupt request with stamp ``s`` leaves TX only after every posted TLP numbered below ``s`` has left TX or has been retired, and posted TLPs leave in the order in which they arrived, which is number order. A posted TLP counts as retired when it ends with ``nullify`` on its way in, or when the link goes down while it is queued.

The harness keeps two shadow counters: the numbers that rx_parse has handed out, which may run ahead of the posted stream, and the next number that the posted stream must carry. One number is picked freely as it is made, and one TLP of that number freely as it arrives. The harness then follows that TLP until its final piece has left TX or it is retired. Each input carries a mark that the harness sets from the shadow counters: requests carry it in tag bit 0, completions in requester ID bit 0, and posted TLPs in address bits 12 and 13 (watched TLP, and arrived after the watched TLP). The output headers are decoded from the TX stream, so the checks depend only on what leaves the unit. Because both picks are free, the checks cover every number and every TLP.

The environment follows the interface:

- Posted TLPs arrive in number order, a number ends with the TLP or marker that has ``last`` set, and a marker is one transfer.
- Stamps and posted numbers are never ahead of the numbers made, and fewer than 2,048 numbers are open at once.
- Writes carry at most 128 DWs, do not cross 4 KiB and have as many payload beats as their length asks for, unless they end with ``nullify``.
- Credits, TX ready, interrupt ready, link state and the bus/device/function number are free. The max payload size changes only while the link is down.

Valid and payload stability are not assumed, so the proof also covers sources that break the handshake rules.

Completion of forwarded reads
-----------------------------

The property is the one of the Reads section: every forwarded read gets exactly one final completion, either its last successful completion or one completion with status UR or CA, through timeout and link down on either side. The proof covers the safety half. One request, picked freely as it is offered, carries tag bit 7, and the harness checks that no completion to the requester carries that tag before the request was offered or after its final completion. A completion is final when its status is not SC or when its byte count (zero meaning 4,096) fits in its own payload. Once the requester link has been down, the read is no longer checked, because the TX orderer of the requester side drops what the read path sends for it.

The proof uses 4 tags (``NUM_TAGS = 4``) and reads of 1 to 8 DWs, which still split at 256-byte lines and at the 64-byte completion boundary. The timeout is set to its minimum of 50 us and the microsecond tick is free. Completions from the completer are free in every header field and well framed, and both links go up and down freely. The size settings stay fixed for a run.

Abstractions
------------

The proofs replace the RAM wrappers with ``gva_ram_1r1w_abstract.sv`` and ``gva_ram_sp_abstract.sv``. A store one bus beat wide returns free data on every read, because it only holds payload, which no property reads. Every other store is an exact flop array of its real depth and width, so the TX request queue and the read tables behave as in the RTL.

Known failures
--------------

The TX proof finds that an interrupt request can be raised while a posted TLP of an earlier number is still in the TX output queue. This happens when a number ends with a retire marker, or with a write that is retired because it arrived with ``nullify``, after an earlier TLP of the same number (``last`` clear). The marker advances ``txo_pnum_done`` at once, because the retire queue only holds numbers whose last TLP left with data. The same stamp check for reads and completions is safe, because they follow the posted TLP through the same output queue.

The read proof finds a read that gets two final completions. The completer returns all data of a 4-DW read, the completer link then goes down while the completion to the requester is held by backpressure, and the read path sends the successful completion and afterwards a Completer Abort for the same read. The requester link stays up throughout.
