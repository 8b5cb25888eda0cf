Formal proofs
=============

Six properties of the requirements are checked with SymbiYosys on the unit RTL: the ordering of the plain path's TX stream, the TX credit rule, one final completion for every forwarded read, and three properties of the sealed path. Each proof has a harness in ``dv/formal`` that drives the unit's inputs with free values under the interface rules, and each property is also written as concurrent SVA in a checker in ``dv/sva``, so that the simulator checks it in the unit and top-level testbenches too. The read property did not close as one proof of the whole read path, so it is split into parts, each proved on a unit of the read path. Composition of the read property shows how the parts fit together and which links between them are not proven. Two bounded checks cover the copy engine: the local stamp of the TX orderer on side E, and the tags and status writes of gva_copy.

Running the proofs
------------------

Each ``.sby`` file has a ``bmc``, a ``prove`` and a ``cover`` task, except ``gva_read_dir_final.sby``, ``gva_tx_order_local.sby`` and ``gva_copy_final.sby``, which have no ``prove`` task. The ``bmc`` task searches for a counterexample up to a fixed depth. The ``prove`` task closes the property for every depth. The ``cover`` task finds the first step at which the harness reaches the events that its property is about, which shows that the ``bmc`` depth goes past them.

``make formal`` runs the ``bmc`` and ``prove`` tasks of every proof through ``dv/formal/run.sh``, with ``build/formal`` as its output folder. It starts the tasks with the longest time limit first and runs ``FORMAL_JOBS`` of them at a time, every core by default and four in ``make check``, where the proofs run beside the tests. ``FORMAL_TASKS`` selects the kinds of task. The ``cover`` tasks are not run by ``make formal``, and you run one with ``sby -f <proof>.sby cover`` in ``dv/formal``.

.. code-block:: sh

   make formal
   make formal FORMAL_TASKS=bmc FORMAL_JOBS=3

The script prints each task's result and run time and keeps the log of each task beside its work folder (``build/formal/<proof>_<task>.log``). It fails unless every task reports PASS, so a counterexample, a time-out, an undecided engine, a proof without the task or a missing sby fails the run. Two lists in ``dv/formal`` name the exceptions, each entry with its reason. A proof listed in ``bounded_only.txt`` has no ``prove`` task, and its ``prove`` is reported as BOUNDED ONLY. A ``prove`` task listed in ``known_undecided.txt`` is reported as a known issue when it ends undecided, while a counterexample still fails the run. ``bounded_only.txt`` lists ``gva_read_dir_final``, ``gva_tx_order_local`` and ``gva_copy_final``, and ``known_undecided.txt`` has no entries, so every ``prove`` task must pass. A counterexample trace is left in ``build/formal/<proof>_<task>/engine_0/trace.vcd``, and a failed induction step in ``trace_induct.vcd`` beside it.

The plain-path units and the sealing stages gate clocks through ``gva_clock_gate``, so every proof runs with ``multiclock on``. The clock and reset come from ``gva_formal_clock.v``, which is read with the Verilog frontend because its flops run on ``$global_clock``. read_slang ignores the ``gclk`` attribute, and a clock built from it could stall for any number of solver steps, which leaves k-induction with too little to work with. The clock toggles on every solver step, and every check is made in the low half of the cycle, where the values are those that the next rising edge samples. Reset is held for the first three steps, and the first check is made at step 4, so step ``n`` lies ``(n - 4) / 2`` clock cycles after reset.

Results
-------

Every proof runs at the formal sizes of the specification: 2 contexts, 4 read tags, 2 hold buffers and 64-byte records, where the unit has the size. gva_tx_order has none of these sizes and runs at its default sizes as the device-side instance (``SIDE_IS_HOST = 0``).

.. list-table:: Proof results
   :header-rows: 1
   :widths: 20 18 14 22 13 13

   * - Proof
     - Unit
     - ``bmc`` depth
     - First event reached (``cover``)
     - ``bmc`` result
     - ``prove`` result
   * - ``gva_tx_order_order``
     - ``gva_tx_order``, default sizes
     - 27 steps (about 11 cycles)
     - a marked read and completion after the watched posted TLP, step 16
     - PASS in 53 s
     - PASS in 114 s
   * - ``gva_tx_order_credit``
     - ``gva_tx_order``, default sizes
     - 20 steps (8 cycles)
     - a completion that takes the last CPLH credit after an own TLP, step 10, a header that waited for credits in the output register, step 12, a TLP judged after one taken in the cycle of a link rise, step 16, and a completion or posted write offered ahead of a read that went back to its queue, step 18
     - PASS in 80 s
     - PASS in 75 s
   * - ``gva_read_dir_final``
     - ``gva_read_dir``, 4 tags, 64-byte records
     - 32 steps (14 cycles)
     - a link-down answer, step 16, and a timeout answer, step 24
     - PASS in 161 s
     - none (bounded only)
   * - ``gva_np_tags_final``
     - ``gva_np_tags`` with ``gva_np_sweep``, 4 tags
     - 50 steps (23 cycles)
     - ends by a completer link down, step 10, by the completion of a header that TX held across a link down, step 12, by the sweep, step 16, and a ready piece chosen after waiting in a fair run, step 18
     - PASS in 38 s
     - PASS in 9 s
   * - ``gva_np_tags_open``
     - ``gva_np_tags`` with ``gva_np_sweep``, 4 tags, open read rules
     - 50 steps (23 cycles)
     - ends by a completer link down, step 10, by the completion of a header that TX held across a link down, step 12, by the sweep, step 16, and a ready piece chosen after waiting in a fair run, step 18
     - PASS in 39 s
     - PASS in 18 s
   * - ``gva_np_tags_intake``
     - ``gva_np_intake`` with ``gva_np_match``, 4 tags
     - 40 steps (18 cycles)
     - an accepted data completion, step 6, its line commit, step 8, and an acceptance in the cycle after a commit, step 10
     - PASS in 3 s
     - PASS in 3 s
   * - ``gva_np_request_final``
     - ``gva_np_request``, 4 tags
     - 80 steps (38 cycles)
     - a last piece chosen, step 6, a status completion, step 8, and one after its end waited in a fair run, step 26
     - PASS in 70 s
     - PASS in 3 s
   * - ``gva_np_request_split``
     - ``gva_np_split``
     - 60 steps (28 cycles)
     - the last of 2 or more sub-requests, step 8, and the last of 5 or more, step 14
     - PASS in 41 s
     - PASS in 3 s
   * - ``gva_np_request_glue``
     - ``gva_read_dir``, 4 tags, 64-byte records, every input free
     - 24 steps (10 cycles)
     - a status completion chosen, step 10, and a data job taken by the buffer, step 18
     - PASS in 20 s
     - PASS in 7 s
   * - ``gva_np_request_range``
     - ``gva_read_dir`` without sealed reads, 4 tags
     - 24 steps (10 cycles)
     - a data job and its first half, step 18, and its second half, step 20
     - PASS in 19 s
     - PASS in 5 s
   * - ``gva_cpl_buf_final``
     - ``gva_cpl_buf``, 4 tags
     - 32 steps (14 cycles)
     - a status completion, step 8, a held data job after its pass, step 10, and a 256-byte job of 16 lines, step 40
     - PASS in 154 s
     - PASS in 12 s
   * - ``gva_np_seal_walk_retire``
     - ``gva_np_seal_walk`` with ``gva_np_seal_groups``, 4 tags, 64-byte records
     - 60 steps (28 cycles)
     - a retire, step 6, a step held in the cycle of its read's end or of a source without an end, step 8, a record start and two open metadata tags, step 14, and a drop, step 16
     - PASS in 62 s
     - PASS in 15 s
   * - ``gva_keys_counter``
     - ``gva_keys``, 2 contexts
     - 32 steps (14 cycles)
     - the first allocation, step 26
     - PASS in 83 s
     - PASS in 8 s
   * - ``gva_seal_inbound_release``
     - ``gva_seal_inbound``, 2 contexts, 2 buffers, 64-byte records
     - 100 steps (48 cycles)
     - the first release beat, step 82
     - PASS in 34 s
     - PASS in 20 s
   * - ``gva_seal_inbound_zero``
     - ``gva_seal_inbound``, 2 contexts, 2 buffers, 64-byte records
     - 30 steps (13 cycles)
     - a buffer reuse, step 18
     - PASS in 44 s
     - PASS in 10 s
   * - ``gva_tx_order_local``
     - ``gva_tx_order``, default sizes
     - 28 steps (12 cycles)
     - a marked completion after the watched engine write, step 16, a marked interrupt after it, step 18, and a marked read after it, step 22
     - PASS in 65 s
     - none (bounded only)
   * - ``gva_copy_final``
     - ``gva_copy`` as built
     - 30 steps (13 cycles)
     - a descriptor fetch, step 12, the first request and status write, step 24, and a status write after a metadata report, step 38
     - PASS in 452 s
     - none (bounded only)

Six proofs build the issue, walker or tag-table modules of the read tracker: ``gva_read_dir_final``, ``gva_np_tags_final``, ``gva_np_tags_open``, ``gva_np_request_glue``, ``gva_np_request_range`` and ``gva_np_seal_walk_retire``. Their ``bmc`` and ``prove`` results and times come from single runs of ``sby -f -d <folder> <proof>.sby <task>`` in ``dv/formal`` on this tree, three at a time, on the 8-core build machine, which other jobs shared at a load average of about 10 to 16. The results of the TX ordering, local stamp and credit proofs come from single runs in the same way on this tree, at most three tasks at a time, at a load average of about 40 to 55. The other rows are the verdict lines of one run of ``make formal FORMAL_JOBS=5`` on an earlier tree with the same units and harnesses for those proofs, on the same machine, which a mutant run, a coverage run and a CI rehearsal shared at a load average of about 17 to 30. That run took 728 s (about 12 minutes). The first events come from single runs of ``sby -f -d <folder> <proof>.sby cover`` in ``dv/formal``, on this tree for the walker, tag-table and TX orderer proofs and on earlier trees for the others, and the copy engine's harness reached them at steps 10, 22, 22, 36 and 38 after its framing rule was added. Every ``prove`` task that passed closed by k-induction with smtbmc and Bitwuzla, over the depth that its section gives. The ``bmc`` tasks use smtbmc and Bitwuzla, except those of the release, tag-table, intake, walker, whole read path, posted ordering and local stamp proofs, which use abc ``bmc3``. The last three moved to abc ``bmc3`` after smtbmc ran past their limits at the depths above in a run that a layout shared, and the ``bmc`` row of the whole read path comes from a single run with abc ``bmc3``, three at a time, at a load average of about 12. The release proof needs 100 steps, and smtbmc took 9 minutes to search its unguided harness to step 77. Every task passes on this tree.

Time limits
~~~~~~~~~~~

CI runs the proofs beside the tests, the mutants and the coverage build with four jobs, which slows each task three to four times against an idle machine. The whole-path read ``bmc`` task and the TX ordering ``bmc`` task took 836 s and 767 s in the run of ``make formal`` described under Results, so their limits are 1,800 s, and the limits of the other ``bmc`` tasks are 600 s, about four times their longest time there:

.. list-table:: Task time limits
   :header-rows: 1
   :widths: 40 30 30

   * - Proof
     - ``bmc`` limit
     - ``prove`` limit
   * - ``gva_tx_order_order``
     - 1,800 s
     - 1,200 s
   * - ``gva_tx_order_credit``
     - 600 s
     - 300 s
   * - ``gva_read_dir_final``
     - 1,800 s
     - no ``prove`` task
   * - ``gva_np_tags_final``
     - 600 s
     - 300 s
   * - ``gva_np_tags_open``
     - 600 s
     - 300 s
   * - ``gva_np_tags_intake``
     - 600 s
     - 300 s
   * - ``gva_np_request_final``
     - 600 s
     - 300 s
   * - ``gva_np_request_split``
     - 600 s
     - 300 s
   * - ``gva_np_request_glue``
     - 600 s
     - 300 s
   * - ``gva_np_request_range``
     - 600 s
     - 300 s
   * - ``gva_cpl_buf_final``
     - 600 s
     - 300 s
   * - ``gva_np_seal_walk_retire``
     - 600 s
     - 300 s
   * - ``gva_keys_counter``
     - 600 s
     - 120 s
   * - ``gva_seal_inbound_release``
     - 600 s
     - 300 s
   * - ``gva_seal_inbound_zero``
     - 600 s
     - 300 s
   * - ``gva_tx_order_local``
     - 900 s
     - no ``prove`` task
   * - ``gva_copy_final``
     - 1,200 s
     - no ``prove`` task

The tasks with the longest limits start first, and the short tasks run on whichever job frees first. In the run above the whole-path read ``bmc`` task was the longest, at 836 s against its limit of 1,200 s, and it set the time of the whole run. In ``make check`` the proofs share the machine with the simulator's tests, the mutants and the coverage build, which slows every task about three to four times. In a clean-clone run the TX ``bmc`` task, which passes in about 150 s alone, reached its former limit of 600 s and failed, and the whole-path read ``bmc`` task took 369 s. The limits of the long tasks are therefore 1,200 s.

TX ordering
-----------

The property is the one of the Ordering section of the interface specification. A read, a completion or an interrupt request with stamp ``s`` leaves TX only after every posted TLP numbered below ``s`` has left TX or has been retired, and posted TLPs leave in the order in which they arrived, which is number order. A posted TLP counts as retired when it ends with ``nullify`` on its way in, or when the link goes down while it is queued.

The harness keeps two shadow counters: the numbers that rx_parse has handed out, which may run ahead of the posted stream, and the next number that the posted stream must carry. One number is picked freely as it is made, and one TLP of that number freely as it arrives. The harness then follows that TLP until its final piece has left TX or it is retired. Each input carries a mark that the harness sets from the shadow counters: requests carry it in tag bit 0, completions in requester ID bit 0, and posted TLPs in address bits 12 and 13 (watched TLP, and arrived after the watched TLP). The output headers are decoded from the TX stream, so the checks depend only on what leaves the unit. Because both picks are free, the checks cover every number and every TLP.

The environment follows the interface:

- Posted TLPs arrive in number order, a number ends with the TLP or marker that has ``last`` set, and a marker is one transfer.
- Stamps and posted numbers are never ahead of the numbers made, and fewer than 2,048 numbers are open at once. A number is open from the time it is made until ``txo_pnum_done`` has passed it. Only posted TLPs take a number, so the buffers between rx_parse and TX bound the open numbers far below this limit.
- Writes carry at most 128 DWs, do not cross 4 KiB and have as many payload beats as their length asks for, unless they end with ``nullify``.
- Credits, TX ready, interrupt ready, link state and the bus/device/function number are free. The max payload size changes only while the link is down.

Valid and payload stability are not assumed, so the proof also covers sources that break the handshake rules.

Induction invariants
~~~~~~~~~~~~~~~~~~~~

The ``prove`` task uses k-induction, so the harness asserts the invariants below besides the four properties. Each holds in every reachable state, and the ``bmc`` task checks them from reset like the properties. The harness marks the last beat of the watched TLP as it enters the issue stage, and moves the mark along with the beat into the output register and into the retire FIFO, exactly as the unit moves its entries. The issue stage and the output register are the two places of the output path, because the stage holds its beat while the output register is full.

.. list-table:: TX induction invariants
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Invariant
   * - Counters
     - The shadow link and input framing match the unit. The posted number taken (``pnum_accepted_q``) equals the next number that the posted stream must carry. Counted from ``txo_pnum_done``, the retire FIFO entries, ``pnum_issued_q``, the posted number taken and the numbers made never decrease in that order, and the numbers made are less than 2,048 ahead.
   * - Posted queue
     - The head entry carries ``pnum_issued_q``, each entry carries the number of the one before plus its ``last`` bit, and the number taken follows the tail entry. Every entry is at most 128 DWs and does not cross 4 KiB, and its split flag matches the current max payload size while the link is up. The open entry is the newest, is no marker and has no recorded end.
   * - Split pieces
     - A piece in progress belongs to a split head entry that ended without ``nullify``, and its offset lies inside the entry. A latched piece has the address, length and final flag that the current offset gives.
   * - Watched TLP
     - At most one entry carries the watch mark, with the watched number and the end address that the harness recorded, and entries after it carry the after mark while entries before it do not. While the watch is open and the link is up, the TLP is either in the queue or its marked last beat is in the output path, never both. Its final header is in the output path while the watch waits for it, and it is gone once the harness has seen it leave.
   * - Output path
     - A beat that the stage reads from the payload RAM is never a header. A retiring beat is the last beat of a posted TLP and never its header, at most one is on its way out, and while the posted stream is open a header lies behind it. The retire FIFO holds one entry for each retiring beat in the output path, in the same order, and the entry of the watched last beat carries the watched number.
   * - Marked requests
     - Every queued read with a mark has a stamp above the watched number. A marked read or completion header in the output path means that ``pnum_issued_q`` has passed the watched number, and while the watch is open it sits behind the watched last beat, as does every posted header with the after mark.
   * - Interrupt
     - A held interrupt with a mark means that ``txo_pnum_done`` has passed the watched number, which never happens while the watch is open.
   * - Read claim
     - The read flags of the issue stage and the output register are set exactly when they hold a read header, and a read header never waits in the output register. A read is claimed exactly while its header is in the issue stage or its return is one cycle old, and a claimed read is the head of the NP queue.

A read header that no longer fits at the recheck of the output register is not loaded there, and stays at the head of the NP queue until it is granted again. Without the read claim invariants, the induction step starts from a posted header in the issue stage that carries the read flag, which the unit drops instead of loading, and fails on ``streaming_final_a``.

Simulation checker
~~~~~~~~~~~~~~~~~~

The simulator checks the same four properties with ``gva_tx_order_order_sva``, which is bound to both gva_tx_order instances in the unit and top-level testbenches. Instead of one watched TLP, it keeps every posted TLP, read and completion that the unit has taken, with its number or stamp, and checks every TX header and interrupt against them.

A posted TLP that the checker has taken can be dead, because it arrived with ``nullify`` or because the link dropped while it was queued. A dead TLP still leaves TX when its header was issued before it died, and then it ends with ``nullify`` unless a link drop killed it and all its beats were offered by 1 cycle after the fall. A TLP flushed by a link drop can leave only as the first header after the drop, since the flush empties everything behind the output register. A leaving header is therefore matched to the first queued TLP that covers its address range, looking past dead TLPs but not past a live one, and every dead TLP ahead of the match is dropped from the queue as the header leaves. An earlier version dropped only the dead TLPs that did not share the 4 KiB page of the leaving header. After a write that was nullified on its way in and never sent, or a write flushed by an enclave link down, a later write to the same page left the dead TLP at the head of the queue, and the next posted header, read or completion was reported out of order (in ``top_sealed_failed_piece`` and ``top_sealed_in_events``). The unit sent every TLP in order in both tests.

The ``cover`` task asks for the watched TLP leaving TX and for a marked read and a marked completion leaving after it (``watched_left_c``, ``read_after_posted_c`` and ``completion_after_posted_c``). All three are reached at step 16 (6 cycles after reset), so the ``bmc`` depth of 27 steps covers reads and completions that waited for an earlier posted write.

Local stamp of the TX orderer
-----------------------------

On side E the copy engine's writes enter tx_order(E) beside the inbound posted stream and carry no posted number. tx_order(E) counts them as they enter its P queue. Every read, completion and interrupt request waits at its input, from the cycle in which it is first offered, until the engine writes that had entered by then have been issued from the P queue or flushed, and an interrupt also until they have left the output register. Reads wait at the NP input like the completion sources, so the NP queue keeps no count of its own. The property is that no read, completion or interrupt request that entered tx_order(E) after an engine write leaves before that write has left TX, or before the link has dropped it.

The harness (``gva_tx_order_local_formal.sv``) builds gva_tx_order as the device-side instance and drives its engine input (``copy_txo_valid``, ``copy_txo_beat``, ``copy_txo_desc``) beside the inbound posted stream. One engine write is picked freely as it enters, by address bit 12 of its header, and the harness follows it until its final piece has left TX or the link goes down while it is queued. Every read, completion and interrupt request is marked when it first shows on its input after the watched write has entered: reads in tag bit 0, completions in requester ID bit 0 and interrupts in vector bit 0. A request that first shows in the cycle in which the watched write enters is not marked. The checks decode the TX stream and the interrupt output:

- ``read_after_engine_a``: no marked read leaves TX while the watched write is queued;
- ``completion_after_engine_a``: no marked completion leaves TX while the watched write is queued;
- ``irq_after_engine_a``: no marked interrupt is taken by the controller while the watched write is queued.

The environment follows the interface:

- The inbound posted stream follows the rules of the TX ordering proof (number order, markers alone, framing by length, at most the maximum payload size and no 4 KiB crossing), with the internal bit and address bit 12 clear.
- An engine write is an MWr with ``internal`` and ``last`` set and ``marker`` clear, of at most one record (64 DWs), framed by its length, within one 4 KiB page and never nullified.
- The stamps of reads, completions and interrupts are not ahead of the numbers that rx_parse has made.
- Every source holds its request and its header until the unit takes it. The TX ordering proof does not need this, but this one does, because the unit counts the engine writes ahead of a waiting read, completion or interrupt from the cycle in which it first shows.
- The link, its credits and the ready inputs are free, and the maximum payload size changes only while the link is down.

The ``cover`` task reaches the watched write leaving TX and a marked completion after it at step 16, a marked interrupt after it at step 18 and a marked read after it at step 22 (9 cycles after reset). The ``bmc`` depth of 28 steps (12 cycles) therefore covers requests that waited for an engine write, with 3 cycles to spare. The search time doubles about every two steps past step 24, and 30 steps took 3 minutes alone, so 28 steps keep the task within a few minutes in CI.

The harness has no ``prove`` task and is listed in ``bounded_only.txt``, because the k-induction invariants of the posted queue, the output path and the wait registers of the engine input are not written. A planted fault, applied to a copy of the RTL, in which the NP input no longer waits for the engine writes (``local_hold`` tied low), fails ``read_after_engine_a`` at step 18 (7 cycles after reset). The harness therefore detects a read that passes an engine write.

The simulator checks the same three properties with ``read_after_local_a``, ``completion_after_local_a`` and ``irq_after_local_a`` of ``gva_tx_order_order_sva``, which follows every engine write on the merged posted stream of the unit. These are the concurrent form of this proof, so no second checker was written.

TX credits
----------

The property is the credit rule of the Credits section of the interface specification, checked at the ports of gva_tx_order. A TLP that the unit sends must fit ``(limit - (consumed + own_consumed + n)) mod 2^w <= 2^(w-1)`` for every type that it needs, with ``w`` of 8 for headers and 12 for data. The unit uses a new limit and a new own count from the cycle after the controller drives it, so a TLP whose sop beat TX first shows in cycle ``f`` must fit with the limit and own count of cycle ``f - 1``.

The harness (``gva_tx_order_credit_formal.sv``) builds gva_tx_order as the device-side instance with every input free under the rules below. It decodes the class, length and credits of each TLP from DW0 of its header on TX, with the credits written apart from the unit's functions, and counts the credits of the TLPs sent on the present link. A TLP is charged to the link on which TX takes its sop beat, and it is added to that link's count when TX takes its last beat. One whose sop beat TX takes while the port's ``link_up`` is low, or whose last beat carries ``nullify``, is not sent and counts nowhere. The counts restart in every cycle in which ``link_up`` is low, so a TLP whose sop beat TX takes in the cycle in which ``link_up`` rises, or later, counts against the new link. A TLP of several beats whose sop beat TX took before the fall, and whose last beat TX takes after the rise, leaves whole (see Link events) but counts against the old link, and so not against the new one.

.. list-table:: Credit assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``posted_header_a``, ``posted_data_a``
     - a posted write that is sent fitted its PH and PD credits when its sop beat was first offered
   * - ``read_header_a``
     - a read that is sent fitted its NPH credit when it was first offered
   * - ``completion_header_a``, ``completion_data_a``
     - a completion that is sent fitted its CPLH credit, and its CPLD credits if it carries data, when its sop beat was first offered
   * - ``frame_start_a``, ``frame_inside_a``
     - TX is offered a beat without sop only inside a TLP whose sop beat it has taken, and a sop beat only outside one, so every TLP that TX starts ends with exactly one last beat, with or without ``nullify``
   * - ``read_wait_a``, ``read_waited_a``
     - a read header never waits unoffered in the output register, and a header that TX first sees after waiting there is never a read

The last two rows follow from the Ordering and Credits sections of the interface specification. A read header that no longer fits its NPH credit when it reaches the output register goes back to the head of its queue and its charge is returned, so the posted writes and completions behind it can pass. A posted or completion header that no longer fits waits in the output register.

The fit takes the limit and own count of the cycle before the first offer and the credits of the TLPs taken on the link up to that cycle. A TLP first offered in the cycle after one with ``link_up`` low is not judged, because it was issued for a link that has ended. It still counts when TX takes it on the new link.

The controller model follows Credits and Link events:

- The limits only grow, by less than half the count space in a cycle, and never run more than half the count space ahead of the credits consumed (the TLPs taken and the own count). At link up the limits start afresh and cover those credits and the TLP that TX shows, as the smallest initial credits of PCIe cover any one TLP. The infinite flags stay fixed while the link is up.
- The controller commits at most one TLP of its own in a cycle, so a header own count grows by at most 1 and a data own count by at most 256 in a cycle. It raises an own count only when the limit covers its TLP after every TLP taken on the link, the sop beat that TX shows and the TLP that TX has started on the link. The own counts start from zero at link up.
- TX ready and ``link_up`` are free, and the max payload size changes only while the link is down.

The other inputs follow the interface. The posted stream is framed as in the TX ordering proof, without the rules on numbers. Engine writes are framed as in the local stamp proof. The completion buffer frames each completion by its length from the lower address, at most 128 DWs, ends it with the header exactly when it carries no data, and never sets ``nullify``. Local completions carry 1 or 2 DWs. Stamps, posted numbers and interrupts are free.

Induction invariants
~~~~~~~~~~~~~~~~~~~~

The ``prove`` task uses k-induction to a depth of 4 steps. The unit charges a TLP when it grants it into the issue stage, so the invariants tie its consumed counts to the harness's counts and to the headers in the output path.

.. list-table:: Credit induction invariants
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Invariant
   * - Link and handshake
     - The registered link state, limits, own counts and max payload size match the harness, a held TX beat is valid, and the TLP that TX has started matches the unit's ``tx_open_q`` and has the credits of a real TLP. A TLP that TX started before the present link, apart from the cycle after a fall, has its last beat in the output register or an abort beat pending.
   * - Output path
     - The beats in the output register and the issue stage follow the TLP that TX has started, a pending abort beat and each other in stream order, the stream state is idle exactly when the newest beat is a last beat, a header carries ``eop`` exactly when it is a read or a completion without data, only a last beat carries ``nullify``, and the class and read flag recorded with a header match its DW0. A pending abort beat follows a beat in the output register that is not a last beat or, when the output register is empty, a TLP that TX has started.
   * - Counts
     - Apart from the cycle after a fall, each consumed count of the unit equals the credits taken on the link plus those of the headers in the issue stage and the output register and of the TLP that TX has started on the link, less a TLP that will end with ``nullify`` or an abort beat. A read header that went back to its queue still counts until its charge is returned in the next cycle. The limits cover the credits consumed, and the TLP that TX holds or has started on the link, unless it will end with ``nullify``, still fits as it did when first offered. A TLP that did not fit when first offered and that TX holds or has started on any link will end with ``nullify`` or an abort beat.
   * - Posted queue
     - Each posted entry records the data credits of its length and a split flag that matches the max payload size, the open entry is the newest and has no recorded end, a latched piece belongs to the split head entry and has the length that its offset gives, and a streamed write is the newest TLP in the output path, with the head entry's data credits.
   * - Read claim
     - A read is claimed exactly while its header is in the issue stage or its return is one cycle old, and a claimed read is the head of the NP queue.

The abort invariant names what a pending abort beat follows, because the framing assertions need it. With only the former rule, that it follows no last beat without ``nullify``, the induction step started from an abort beat in the output register with a second abort pending and failed on ``frame_start_a``.

Counterexamples and reach
~~~~~~~~~~~~~~~~~~~~~~~~~

The ``bmc`` task passes to 20 steps and the ``prove`` task passes on this tree. Each fault below is found by the ``bmc`` task on a copy of gva_tx_order that carries the fault. With the recheck at the output register removed, it fails at step 10 (cycle 3) on ``completion_header_a``, with or without the invariants. With a CPLH limit of 2 and an own count of 1, a completion of the completion buffer is granted in cycle 1, the controller commits a second own completion in cycle 2 while the header waits in the issue stage and TX shows nothing, and the completion is first offered in cycle 3 against 3 CPLH. With the held charge removed, it fails at step 12 on the count invariant of CPLH, and without the invariants at step 16 (cycle 6) on ``completion_header_a``. A local completion without data enters the output register in cycle 2, in which ``link_up`` is low, and is first offered in cycle 3, in which ``link_up`` rises again. TX takes it in cycle 5 with ``link_up`` high, which charges it to the new link, but the unit restarts its count at zero and offers a second completion in cycle 6 that the new CPLH limit no longer covers.

With the two branches of the abort register in their former order, a link fall in the cycle in which the abort beat loads keeps the abort pending. The ``bmc`` task fails at step 16 (cycle 6) on the abort invariant, and without the invariants at step 18 (cycle 7) on ``frame_start_a``. A completion with data is granted in cycle 1 and first offered in cycle 3, in which the link falls. The link comes back up in cycle 4 and falls again in cycle 5, in which TX takes the header and the abort beat loads. TX takes the abort beat in cycle 6, and in cycle 7 a second abort beat is offered with no TLP open. With the four files of gva_tx_order as they were before a read header went back to its queue, the ``bmc`` task fails at step 16 (cycle 6) on ``read_wait_a``. A read is granted in cycle 4 against an NPH limit of 5 and an own count of 4, the controller commits own reads in cycles 4 and 5, and the read fails its recheck in cycle 5 and waits unoffered in the output register in cycle 6. For this run the harness leaves out the claim invariants and the refund term, whose signals the older files lack.

The ``cover`` task reaches a completion that takes the last CPLH credit after an own TLP at step 10 (``last_credit_c``), a TLP first offered after its header waited for credits in the output register at step 12 (``waited_c``), a TLP judged after one taken in the cycle of a link rise at step 16 (``relink_taken_c``) and a completion or posted header first offered while a read that went back to its queue waits there at step 18 (``read_passed_c``), so the ``bmc`` depth of 20 steps covers each of them. A ``bmc`` step past 20 costs more than a minute on a shared machine, so the depth keeps the task within a few minutes.

Simulation checker
~~~~~~~~~~~~~~~~~~

``gva_tx_order_sva``, which is bound to every gva_tx_order in the unit and top-level testbenches, checks the credit rule when TX first sees a header, and checks the framing and the read rule above as concurrent assertions on the unit's TX port (``frame_start_a``, ``frame_inside_a``, ``wait_read_a`` and ``waited_read_a``). On a copy of gva_tx_order as it was before a read header went back to its queue, ``tx_order.s1`` fails on ``wait_read_a`` and ``waited_read_a``. On a copy with the abort fault above, ``tx_order``, ``tx_order_records``, ``top_credits``, ``top_own_credit_race`` and ``top_held_read_link_flap`` still pass, because none of them has TX take a header in the cycle of a second link fall, so only the proof covers that case.

Completion of forwarded reads
-----------------------------

The whole-path harness ``gva_read_dir_final`` (``gva_read_dir_formal.sv``) builds gva_read_dir and searches it to a bounded depth. It checks the property as the requirements state it, and each of the parts in the sections that follow proves one piece of it for every depth. The property is the one of the Reads section: every forwarded read gets exactly one final completion, either its last successful completion or one completion with status UR or CA, through timeout and link down on either side. A completion is final when its status is not SC or when its byte count (zero meaning 4,096) fits in its own payload. The harness checks both halves on one read, picked freely as it is offered, which carries tag bit 7 while no other request does:

.. list-table:: Read assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``completion_needs_request_a``
     - no completion with the mark reaches the requester before the read was offered
   * - ``nothing_after_final_a``
     - no completion with the mark follows the final one (at most one)
   * - ``final_within_bound_a``
     - in a fair run, the final completion comes within 1,000 cycles of the offer (at least one)
   * - ``meta_leaves_tag_a``
     - metadata groups of sealed reads never hold all 4 tags, so a data read can always be issued

Once the requester link has been down, the read is no longer checked, because the TX orderer of the requester side drops what the read path sends for it. The last assertion counts the metadata tags that still serve a group. A metadata tag whose group was dropped by a link down is detached or expired, and it still waits for its data or its timeout before it frees. A first version that counted those tags too failed at step 26, where a requester link flap and a completer link down left all 4 tags waiting as detached metadata tags.

The proof uses 4 tags (``NUM_TAGS = 4``) and 64-byte records (``RECORD_BYTES = 64``), and reads of 1 to 8 DWs, which still split at 256-byte lines and at the 64-byte completion boundary. Completions from the completer are free in every header field and well framed, and both links go up and down freely. The harness models the completer side's TX as sending a sub-request in the cycle it takes it with the completer link up, and reports it to the read path in the next cycle. The size settings stay fixed for a run.

The unit is built with sealed reads (``SEALED_READS = 1``), and every request is free to be a sealed read (``sealed`` set with verdict ``VERDICT_SEALED``), so the same checks cover plain and sealed reads. The sealed-read verifier is cut at the ports of the read path, and the harness takes its side with free values under the handshake rules of the read tracker:

- Record ready and line ready are free, and so is the keystream.
- A record gets at most one result, pass or fail, at any time after its record start. The result is held until the read tracker takes it or releases the tag.
- Busy of each tag is free, but it never stays high for more than 6 cycles.
- The metadata base and size are free and fixed for a run, with a size of at least 256 bytes.

A pass may therefore come before the record's data has arrived, which the verifier never does, so the harness allows more than the verifier can do.

Fair runs
~~~~~~~~~

The harness builds the unit with a timeout floor of 2 us (``TIMEOUT_MIN_US = 2``, against 50 us in the product) and sets the timeout to 2 us. The rest of the timeout logic is the product's. The sweep (gva_np_sweep) visits one tag per cycle and ends the sub-request of a tag that has waited for more than the timeout, and it skips a tag whose completion is being received until its next visit. A free constant of the harness picks fair runs, and the bound is checked in those runs only, while the safety assertions hold in every run. In a fair run:

- the microsecond tick comes in every cycle, so a sub-request times out a few cycles after it leaves TX (``timeout_c`` is first reached at step 20);
- TX takes a sub-request and a completion within two cycles of its offer;
- the completer never pauses for two cycles in a row inside a completion it has started;
- record ready and line ready are never low for two cycles in a row while the read tracker offers;
- a record whose last data line the verifier has taken gets a result offered at once.

The completer may still send nothing at all, or only wrong completions, and the links may still go down, so a read must end by its timeout, by a link-down answer or by its completions.

Reach
~~~~~

.. list-table:: Read cover statements
   :header-rows: 1
   :widths: 30 50 20

   * - Cover
     - Event
     - First step
   * - ``link_down_final_c``
     - a final UR or CA completion of the watched read after the completer link went down
     - 16
   * - ``sealed_final_c``
     - a final completion of the watched read, which is sealed
     - 16
   * - ``fair_final_c``
     - a final completion of the watched read in a fair run
     - 16
   * - ``record_start_c``
     - a record start taken by the verifier
     - 22
   * - ``result_pass_c``
     - a pass taken by the read tracker
     - 24
   * - ``timeout_c``
     - a sub-request ended by its timeout
     - 20
   * - ``timeout_final_c``
     - a final UR or CA completion of the watched read after a timeout ended it
     - 28
   * - ``decrypted_final_c``
     - a final SC completion of a sealed watched read
     - not reached by step 31

The ``bmc`` depth of 32 steps (14 cycles) therefore covers link-down answers of plain and sealed reads, the early part of a sealed read (the metadata read, the record start and the results), the first timeout and the Completer Abort that ends the watched read after its own timeout, and it ends 2 cycles after the last of these. The timeouts come 2 cycles later than they did when a sub-request was timed from its issue, because the harness's TX reports a sub-request in the cycle after it takes it. In the latest ``cover`` run, beside other jobs on a shared machine, ``result_pass_c`` was reached after 12 minutes and ``timeout_final_c`` after 24 minutes, and the task then reached its limit of 1,800 s without reaching ``decrypted_final_c``. An earlier run, before the TX report, ended its search at 32 steps after 22 minutes without it. Either way that ``cover`` task does not pass. A decrypted completion needs at least 16 completion beats of the record's data read, and the 1,000-cycle bound of ``final_within_bound_a`` is far beyond every depth that ``bmc`` reaches. The bound was chosen from the timeout with a wide margin: a sealed read takes a metadata and a data sub-request, each ending within one timeout, and it may wait behind at most three other reads on the 4 tags. It was not derived from the RTL cycle by cycle.

Bounded search
~~~~~~~~~~~~~~

The whole-path harness has no ``prove`` task. It is listed in ``dv/formal/bounded_only.txt``, and ``make formal`` runs its ``bmc`` task only. Attempts to close it on the read tracker before the sweep did not converge. abc pdr reached frame 19 with all four assertions and frame 15 with the safety half alone, both at the 50 us floor and with the harness's 2 us timeout, and k-induction would need invariants for the request and tag tables, the sealed walker, the job register and the completion buffer queue at once, and for the liveness half also the age of every tag against the age of the watched read. The property is therefore proved by parts, and this harness remains as a bounded check of the whole path, to 32 steps (14 cycles). The metadata-group rule that it checks to that depth (``meta_leaves_tag_a``) is proved for every depth by ``meta_tags_a`` of the walker proof.

Simulation checker
~~~~~~~~~~~~~~~~~~

The simulator checks both halves with ``gva_read_dir_final_sva``, which is bound to every gva_read_dir in the unit, sealed-read and top-level testbenches. It keeps every offered request by requester ID and tag, fails when a completion to the requester matches no open request (``completion_has_request_a``), and fails when a request stays open on a live requester link for more than 20 timeout periods counted in microsecond ticks (``final_within_bound_a``). Counting ticks keeps the bound independent of the tick rate of a testbench. The ``read_dir`` and ``read_sealed`` unit tests and the ``top_reads``, ``top_link_down_host``, ``top_link_down_tags``, ``top_late_completion`` and ``top_sealed_read`` tests pass with it. A read that was excused when its requester link went down is closed by its final completion too, so a second final completion of it fails ``completion_has_request_a``.

Tag table
---------

The read property is proved in parts, and this part covers gva_np_tags with its timeout sweep (gva_np_sweep). Every issued sub-request tag ends exactly once, by its last completion, an error completion, the timeout sweep or a link down, and a late completion of a tag that ended without its data is dropped by its generation. The proof builds the unit at the formal sizes (``NUM_TAGS = 4``, ``SEALED_READS = 1``) with a timeout floor of 2 us (``TIMEOUT_MIN_US = 2``), and the timeout setting is free between 0 and 7 us and fixed for a run, so the clamp to the floor is covered too.

The harness (``gva_np_tags_final_formal.sv``) watches one tag index, picked freely and held, and keeps a record of its occupancy from the issue until the tag stops waiting: the generation, read and kind given at issue, the last completion written, an error completion, the ends of its read, an expiry by the completer link, whether TX held its header across a link down and the microsecond ticks since the sub-request left TX. The TX report (``sent_valid`` and ``sent_tag``) and the held header (``held_valid`` and ``held_tag``) are free under the TX rules of the assumptions below, and the harness registers the completer link as the read tracker does (``completer_up_q``). The sub-request is queued from its issue with the completer link up until the report that names its index and generation, and the ticks count from that report. A completer link down leaves it queued, and in a later cycle of the link down it leaves the queue and expires unless TX holds its header. A sub-request issued with the link not up is dropped by TX, and its ticks count from the issue. The tag ends when it leaves the waiting state.

.. list-table:: Tag table assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``wait_by_issue_a``
     - the tag waits only after an issue
   * - ``end_cause_a``
     - the tag ends only with its final piece committed, its last metadata line written, an error completion, an expiry by the completer link, more than one timeout of ticks, or a detach after all its data was in
   * - ``commit_waiting_a``, ``commit_attached_a``
     - a piece is committed only from a waiting tag, and a piece chosen by the tag table never from a tag whose read ended, whose link went down or which got an error completion since its issue
   * - ``commit_request_a``, ``commit_final_data_a``, ``commit_last_a``, ``done_with_commit_a``
     - a committed piece names the read of its issue, a final piece comes after the last completion, and the read is done exactly with the final piece of its last sub-request and only with a commit
   * - ``sweep_waiting_a``, ``sweep_open_a``, ``sweep_request_a``, ``sweep_after_timeout_a``, ``sweep_after_left_a``
     - the sweep ends the read of the tag at most once, while the tag waits for data and is not detached, names the read of the issue, only after its sub-request has left TX and only after more than one timeout of ticks since then
   * - ``cpl_live_open_a``, ``intake_open_live_a``, ``cpl_gen_current_a``
     - a completion is looked up as live only against a tag that still waits for data and was not expired by a link down, and the generation read with its header is that of the current occupancy
   * - ``stale_generation_a``
     - a tag index that ended without its data is not issued again with the same generation within one timeout of the end
   * - ``held_queued_a``, ``held_generation_a``
     - while TX holds the header of the tag across a completer link down, the tag stays queued and is not expired, and a tag that TX held and that ends without an expiry ends by its completion and keeps its generation
   * - ``answer_within_bound_a``
     - in a fair run, a tag that still waits for data has at most the timeout plus 9 ticks since its sub-request left TX, plus 8 for every visit after the timeout that skipped it because a completion for its index was being checked or written, so it is answered or released within that bound (checked while fewer than seven such skips have been counted)
   * - ``detached_release_a``
     - a tag whose data or error completion is in and whose read has ended, or whose link went down, leaves in the next cycle
   * - ``chosen_within_bound_a``
     - in a fair run, a piece that is ready for output (``data_eligible``) is chosen within 10 cycles
   * - ``meta_done_live_a``
     - the last metadata line is reported (``meta_done``) only for a waiting metadata tag whose read has not ended and whose lines were not yet all in
   * - ``release_owed_a``, ``release_once_a``, ``release_unused_a``
     - a release to the verifier is sent only for a data read or a drop of a record on the tag, the release of one record becomes pending only once, and it is sent only when the tag no longer serves a read that has not ended

Together with ``accept_generation_a`` of the intake rules below, these assertions drop a late completion. Its header carries the generation of the occupancy that ended, the header check reads the generation of the current occupancy, and the two differ for at least one timeout after the end. A completion that comes later still is outside the rule. The generation rule covers the rest of an index whose generation would wrap. Such an index rests from the sweep's next visit until more than one timeout has passed, and only then starts again at generation 0.

Harness assumptions
~~~~~~~~~~~~~~~~~~~

Every other input of the unit is free, including the link events, the chain inputs, the request flags, the drop and the verifier results. The assumptions below are rules of the neighbours. Each is written in the form that the neighbour's proof can assert, and the composition section below names the assertion that discharges it.

.. list-table:: Tag table assumptions
   :header-rows: 1
   :widths: 25 45 30

   * - Neighbour
     - Rule
     - Discharged by
   * - read tracker issue mux
     - an issue takes a free tag (``tag_free_vector[issue_tag]``) and never comes with a reissue
     - ``issue_free_a`` and ``issue_alone_tag_a`` of ``gva_np_request_glue``
   * - sealed walker
     - a reissue comes only for a tag issued for the first half of a record and reported done (``tag_done_vector``), so there is none at the formal sizes, where records of 64 bytes are never fetched in halves
     - the record size (``RECORD_HALVES`` is 0)
   * - completion intake
     - a completion is accepted (data or error, never both) only in the cycle after its header, for the tag of that header, which was open at the header (``intake_open``) and is live at the check (``cpl_live``)
     - ``accept_alone_a`` and ``accept_checked_a`` of ``gva_np_tags_intake``
   * - completion intake
     - a completion is accepted only after the line stage has committed the end of the previous accepted data completion, and a line commit comes once for each accepted data completion, with the tag and the generation (``cpl_gen``) of its check
     - ``accept_after_commit_a`` and ``commit_owed_a`` of ``gva_np_tags_intake``
   * - read tracker
     - the end port takes the sweep's end only when no other end is offered (``end_other``), and a verifier pass is taken only for a live data tag (``result_live``)
     - built into the harness as in the read tracker
   * - read tracker and walker
     - an issue never takes a tag whose release is pending, and a drop names a free tag without a pending release that is not issued in the same cycle
     - see the composition section
   * - sealed walker
     - a data read of a record is never issued detached, so its tag is released by its commit, its read's end or its drop
     - see the composition section
   * - read tracker
     - nothing is chosen while a prepared piece waits, and a prepared piece is committed only while its tag has kept waiting since the pick
     - ``prep_alone_a`` of ``gva_np_request_glue`` for the first half, and the composition section for the second
   * - settings
     - the max payload size and the timeout setting stay fixed
     - the register rules of the interface specification
   * - read tracker and walker
     - a completer link down is the cycle in which the link falls, and a sub-request or a second half is issued with the completer link not up only in the cycle of a completer link down
     - see the composition section (``a_down_edge`` and ``a_issue_down_edge`` of ``gva_np_tags_final_sva`` check it in simulation)
   * - TX orderer
     - a report comes only while the registered completer link is up, the held header only while it is down and from the cycle after a fall on, it stays the same while it is shown, and it names a tag that was still queued at the fall
     - see the composition section (``a_sent_link_up``, ``a_held_link_down``, ``a_held_after_fall``, ``a_held_stable`` and ``a_held_queued`` of ``gva_np_tags_final_sva`` check it in simulation)

Fair runs
~~~~~~~~~

A free constant picks fair runs, in which the microsecond tick comes in every cycle, the requester link stays up, other ends never take the end port in two cycles in a row, the selection is open (``select_allow``) at least every other cycle while no prepared piece waits, and a prepared piece gets its pass or its end within 2 cycles. The completer may send nothing, and the completer link may go down freely. The time that a sub-request waits in TX is not bounded, because the interface lets the controller hold TX ready low and withhold credits for any time, so the bounds count from the report. In a fair run the sweep pointer reaches a timed-out tag within one round of 4 cycles, and a hold of the end port delays it by at most one cycle in two, so ``answer_within_bound_a`` bounds the wait for data at the timeout plus 9 ticks, which are cycles in a fair run. With a bound of 8 the induction step fails, so 9 is the smallest bound that these invariants prove. With ``detached_release_a``, a tag whose read has ended leaves by the later of the cycle after the end and the timeout plus 10 cycles after its sub-request left TX. A tag of an open read whose data is in leaves when its piece is chosen. Once the piece is ready, which needs the head of its read's chain and, for sealed data, the verifier's pass, the rotation chooses it within 10 cycles (``chosen_within_bound_a``), because every other tag chosen meanwhile moves the rotation closer to it. With a bound of 9 the induction step fails. The time until a piece becomes ready depends on the pieces ahead of it in its read and on the verifier, so this part does not bound it. A requester link down skips the visit of its cycle, so repeated link downs could hold the sweep back, and they are left out of fair runs.

Induction invariants
~~~~~~~~~~~~~~~~~~~~

The ``prove`` task runs k-induction with smtbmc and Bitwuzla over 4 steps, with these invariants asserted beside the properties.

.. list-table:: Tag table induction invariants
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Invariant
   * - Occupancy
     - While the watched tag waits, its generation, read, last flag, kind, detach, expiry, done and queued flags agree with the harness's record, and so does its owner entry. While it can time out, so does its send-time entry, and its age in the sweep (microsecond count less its send time) equals the ticks counted since the send until that count saturates. While it is queued, no ticks, skips or late ticks are counted, and while it is queued with the registered completer link down it is detached (in ``gva_np_tags_open``, no attached tag is queued then). A committed or metadata tag no longer waits.
   * - Sweep
     - The sweep's read register holds the entry of the tag it visits unless that entry was written in the cycle of the read, and the sweep runs while a tag is occupied. In a fair run, once the watched tag's age has passed the timeout, the ticks counted since then plus twice the pointer's distance to the tag stay within 6, or within 7 after a cycle in which another end took the port.
   * - Rest and generation
     - A resting index has generation 7. For one timeout after a tag ended without its data, the index is free or waiting with a higher generation, waits to rest, or has rested for no longer than the ticks counted since that end.
   * - Lookups and lines
     - The owner read with a header that found its tag open is the stored entry of that tag. A tag with a line commit owed at its own generation has no done flag. No tag is issued for a first half.
   * - Releases
     - A pending release of the watched tag is owed. While the tag waits and is not detached, it has no pending release, and as a data tag it owes one.
   * - Prepared piece
     - A prepared piece whose tag still waits has all its data in or is the first half of a split piece.
   * - Rotation
     - In a fair run, while a prepared piece waits, a ready watched piece has waited no longer than the prepared one. Otherwise the cycles it has waited plus twice the rotation's distance to it stay within 9, or within 10 after a cycle in which the selection was closed.

Reach and result
~~~~~~~~~~~~~~~~

Both ``gva_np_tags_final`` and ``gva_np_tags_open``, which runs the same harness, pass their ``bmc`` and ``prove`` tasks (Results). The harness follows the sweep's skip of a tag whose completion is being checked or written. It counts the visits after the timeout that skip the watched tag (``skips_q``), and ``sweep_rank_a`` counts ticks from the timeout or from the last skipped visit. Invariants tie the skip count to the age (``skips_after_timeout_a``, ``skips_age_a``, ``ticks_age_a``), the header in its check cycle to the harness's own header stage (``header_check_a``), and the completion being received to the owed line commit of the same tag (``receiving_owed_a``). Each skip adds one pass of the pointer, 4 cycles at 4 tags, and up to 4 cycles in which the end port is taken, so a skip adds 8 ticks to the bound of ``answer_within_bound_a``. With 7 per skip the ``bmc`` task fails that assertion at step 46, so 8 is the smallest bound. The bound is checked while the skip count is below 7. The proofs do not show that no tag expires while an accepted completion is still unwritten. That rule is checked in simulation only, by ``a_sweep_spares_received`` of ``gva_np_track_sva``.

The ``cover`` task (smtbmc with Bitwuzla, 30 steps) reaches a watched tag ending by a completer link down at step 10, by a detach after its data, by an error completion and by its last metadata line at step 12, a new issue after a tag ended without its data at step 12, a sweep end and a sweep end that waits for the end port, an end by the final piece, a detached tag with its data in leaving and a visit that skips the watched tag (``sweep_skip_c``) at step 14, an end by the sweep and an end by the sweep in a fair run at step 16, a ready piece chosen after waiting in a fair run at step 18, and a fair timeout after a skipped visit at step 24 (``fair_skip_timeout_c``). It also reaches three ends of a tag whose header TX held across a completer link down: by its completion after the header left on the new link and by the expiry when TX took the header with the link still down, at step 12, and by its timeout after the header left, at step 18. The ``bmc`` task runs abc ``bmc3`` to 50 steps (23 cycles), well past these events. A rest needs 8 expiries of one index, at least 3 cycles each, and its end and the reuse of generation 0 lie beyond both depths, so they are covered by the ``prove`` task alone.

On copies of the RTL in which the sweep expires a tag at the timeout instead of after it, or an expiry keeps the generation, the induction step fails (on ``expired_cause_a`` and on ``stale_generation_a``), and abc ``bmc3`` finds the first at step 10 (``sweep_after_timeout_a``). The proof found no fault in the RTL.

The proof does not cover the second half of a record fetched in halves, which needs records larger than 128 bytes. At the product size the tag table relies on the verifier never passing a record before its second half is in. A pass for the first half would let the final piece commit and free the tag in the cycle in which the walker issues the second half on it, which the harness showed when it still allowed reissues with free verifier results. For the release register of the sealed tags it proves that no release comes without a record and none twice for one record. A data tag of a read that is no longer open can time out without being detached, and it then frees without a release, so that every record's release is sent is proved only under the open read assumptions below. Releases also leave in index order, one per cycle, so a stream of records on lower tags could delay a pending release, which the proof does not bound.

Open reads
~~~~~~~~~~

``gva_np_tags_open`` runs the same harness with ``READ_OPEN`` defined, which adds the rules of the request table and the read tracker below as assumptions and proves that the read of every waiting tag that is not detached is active and not ended (``every_read_open_a`` and ``attached_read_open_a``). From that it proves that a piece chosen by the tag table belongs to an open read (``commit_open_a``), that a data tag never frees before its release is pending or sent (``release_armed_a``), and that a prepared piece is committed only while its tag has kept waiting since the pick (``prep_commit_waiting_a``), which the plain harness assumes.

.. list-table:: Open read assumptions
   :header-rows: 1
   :widths: 60 40

   * - Rule
     - Discharged by
   * - an entry closes only by its last piece, a status completion after its end or a requester link down, its end flag rises only by an end or a completer link down and falls only after the entry has closed
     - ``active_fall_a``, ``ended_rise_a`` and ``ended_kept_a`` of ``gva_np_request_final``
   * - an end or a completer link down ends an open read unless its last piece is chosen in that cycle, and a requester link down closes every read
     - the reference of ``gva_np_request_final`` (``active_open_a`` and ``ended_flag_a``)
   * - an attached sub-request belongs to an open read and is never issued in a cycle with a link down or an end of its read
     - ``split_attached_open_a`` of ``gva_np_request_glue`` for the splitter's sub-requests, ``issue_live_a`` and ``end_issue_a`` of ``gva_np_seal_walk_retire`` for the walker's steps at its ports, under that proof's rule that every end comes with a source of its read or with the completer link down, and open for the detach rule of gva_np_issue and for its issue mux, which carries the walker's read to the tag table
   * - an error completion on an attached tag of an open read ends that read in the same cycle
     - open, because the end mux of gva_np_track is in no part
   * - the last piece of a read is chosen only when no other tag of that read waits attached, and no sub-request of the read is issued in that cycle
     - open, because it follows from the order of the chain of pieces, which no proof covers

The induction adds invariants for every tag, not only the watched one: the send-time entry of a tag that can time out names its read, and no tag is both a metadata and a data tag. A waiting prepared piece never has a tag that has left, its tag is a data tag of the read recorded at the pick while it waits attached, and its read is closed otherwise. The ``cover`` task reaches the same events as the plain harness, at the same steps except the sweep ends at step 14, the timeout ends at step 16 and the fair timeout after a skip at step 24, each two steps later.

Intake rules
~~~~~~~~~~~~

The intake rules that the tag table assumes are proved on gva_np_intake by ``gva_np_tags_intake`` (``gva_np_tags_intake_formal.sv``) at 4 tags. The harness drives well-framed completions and leaves every other input free, the tag table's lookups (``intake_open``, ``cpl_live``, ``cpl_gen``, ``cpl_started``), the write stall and the issues included, so the proof assumes nothing about the tag table.

.. list-table:: Intake rule assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``accept_alone_a``, ``accept_checked_a``
     - a completion is accepted as data or as an error, never both, in the cycle after its header, for the tag of that header, which was open at the header and is live at the check
   * - ``accept_after_commit_a``
     - no completion is accepted while the line commit of the previous accepted data completion is owed or in its cycle
   * - ``commit_owed_a``
     - a line commit comes only while one is owed, with the tag and the generation of the accepted completion
   * - ``accept_generation_a``
     - an accepted completion carries in its tag the generation read for its tag (``cpl_gen``)

The induction invariants say that a line commit is owed exactly while the accepted completion still sends data beats or its last line waits in the line stage, that the context register and the line stage carry the tag and generation of that completion, and that a header check finds neither. The ``prove`` task closes by k-induction over 4 steps, and the ``bmc`` task runs abc ``bmc3`` to 40 steps (18 cycles). The ``cover`` task reaches an accepted data completion at step 6, its line commit at step 8, a commit released after a write stall and an acceptance in the cycle after a commit at step 10. With the write stall left out of the intake's ready, the ``bmc`` task fails ``accept_after_commit_a`` at step 10.

Simulation checker
~~~~~~~~~~~~~~~~~~

``gva_np_tags_final_sva`` holds the same rules as concurrent SVA for every tag at once, except ``accept_generation_a``, which is the single generation compare of gva_np_match, and is bound to every gva_np_tags, so the ``read_dir``, ``read_sealed`` and ``read_sealed_formal`` unit tests run it in the simulator, and ``read_dir_vlt`` and ``read_sealed_vlt`` in Verilator. All of them pass with it. It follows reissues of the second half of a record as new waits for data. It also checks the neighbour rules that the proof assumes (``a_issue_free``, ``a_accept_checked``, ``a_accept_after_commit``, ``a_commit_owed``, ``a_issue_unreleased``, ``a_data_issue_attached``, ``a_drop_free`` and ``a_prep_commit_waiting``), and, beyond the proof, that a data tag never stops waiting before its release is pending or sent (``a_release_armed``). The rotation is checked as a count: fewer than ``NUM_TAGS`` pieces of other tags are chosen while a piece is ready (``a_ready_chosen``). The open read assumptions are checked here too, because the tag table's ports show them (``a_attached_issue_open``, ``a_error_ends_read``, ``a_requester_closes``, ``a_end_closes`` and ``a_last_alone``), and so is their result (``a_attached_read_open``). Its bound counts the cycles past the timeout in which no other end takes the end port and no requester link goes down, and fails a tag that still waits for data after ``NUM_TAGS + 4`` of them (``a_timeout_released``), because the timeout and the tick rate of a testbench differ from the fair runs of the proof.

Request table and completion buffer
-----------------------------------

Two parts of the read-completion property are proven on their own units: the request table (gva_np_request, with the splitter gva_np_split) and the completion buffer (gva_cpl_buf). Two more harnesses prove, on the whole read path, the connections inside gva_np_track that both parts assume and the byte ranges of the jobs of plain reads. Every proof below runs at 4 tags and closes by k-induction with smtbmc and Bitwuzla, so each holds at every depth. The ``prove`` tasks run k-induction over 6 steps (request table and splitter), 8 steps (buffer) and 4 steps (connections and job ranges). The ``bmc`` and ``prove`` tasks have a limit of 300 s, except the buffer's ``bmc`` task, whose limit is 600 s because its free payload makes each step slow.

.. list-table:: Request and buffer proofs
   :header-rows: 1
   :widths: 26 24 50

   * - Proof
     - Unit
     - Property
   * - ``gva_np_request_final``
     - ``gva_np_request``
     - a read ends once, by its last piece or by its first error, abort or completer link down, and gets exactly one final choice: its last piece, or one status completion with the status of that first end
   * - ``gva_np_request_split``
     - ``gva_np_split``
     - the sub-requests of a read cover its bytes in order, without gap or overlap, and only the last one reaches the read's end
   * - ``gva_cpl_buf_final``
     - ``gva_cpl_buf``
     - each job taken leaves as exactly one completion, whole and after every earlier job, and the completion is final exactly when the job is
   * - ``gva_np_request_glue``
     - ``gva_read_dir``, every input free
     - the rules that the three proofs above assume about gva_np_track
   * - ``gva_np_request_range``
     - ``gva_read_dir`` without sealed reads
     - every data job of a plain read covers bytes of one 256-byte block

Assumptions
~~~~~~~~~~~

The table below lists every assumption of the three unit proofs and the assertion that discharges it. The assumption names end in ``_m`` in the harnesses.

.. list-table:: Assumptions and their proofs
   :header-rows: 1
   :widths: 26 44 30

   * - Assumption
     - Rule
     - Discharged by
   * - ``take_free_m`` (request)
     - a read is taken only into an inactive entry
     - ``take_free_a`` (glue)
   * - ``commit_open_m`` (request)
     - a piece is committed only for a read that is active and not ended
     - ``commit_open_a`` of ``gva_np_tags_open`` for pieces that the tag table chooses, under the open read assumptions of that proof, and ``prep_commit_open_a`` (glue) for prepared pieces
   * - ``done_with_commit_m`` (request)
     - the last piece is reported only with its commit
     - ``done_with_commit_a`` (glue)
   * - ``end_pending_m``, ``end_alone_m`` (request)
     - a status completion is chosen only for a read whose end waits, and never in the cycle of a commit
     - ``end_pending_a``, ``end_alone_a`` (glue)
   * - ``end_status_m`` (request)
     - an end carries UR or CA
     - ``end_status_a`` (glue)
   * - ``take_idle_m``, ``issue_valid_m``, ``abandon_valid_m``, ``issue_alone_m`` (splitter)
     - a read is taken only while none is split, and a sub-request or an abandon comes only while one is, never both
     - ``take_idle_a``, ``issue_valid_a``, ``issue_alone_a`` (glue)
   * - ``take_page_m`` (splitter)
     - a read never crosses 4 KiB
     - the request rules of the interface specification, which the parser enforces, and no read-path proof
   * - ``job_status_m``, ``job_held_data_m``, ``job_one_held_m``, ``release_discard_m``, ``discard_withdraws_m`` (buffer)
     - a status job carries UR or CA and a data job SC, only a data job is held, one held job at a time with nothing offered while it waits, a pass and a discard never together, and a discard withdraws the offered job
     - the assertions of the same names ending in ``_a`` (glue)
   * - ``job_in_block_m``, ``job_stop_aligned_m``, ``origin_page_m`` (buffer)
     - a data job covers bytes of one 256-byte block below its read's end, stops on a DW boundary unless it stops at the read's end, and the end lies within 4 KiB
     - for plain reads, the block rule by ``job_in_block_a`` (range), and the rest is not proven by any part (see Composition of the read property)
   * - origin marks (buffer)
     - the watched job carries tag bit 7, the jobs after it tag bit 6
     - none needed, because the buffer only copies the tag

The request table also asserts the edges of its flags in a form that the tag-table and walker proofs can assume: an entry becomes active only by its take (``active_rise_a``) and inactive only by its final choice or a requester link down (``active_fall_a``), and its end flag rises only by an end or a completer link down while it is active (``ended_rise_a``) and falls only at a take (``ended_kept_a``).

Request table
~~~~~~~~~~~~~

The harness drives every input of gva_np_request freely under the assumptions above and keeps a reference of each entry: open from its take to its final choice or a requester link down, ended by the first end or completer link down that does not come in the cycle of its last piece, with the status of that end (CA when the completer link goes down in the same cycle). The assertions are:

.. list-table:: Request table assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``final_open_a``
     - a final choice, last piece or status completion, is made only for an open read (at most one)
   * - ``status_after_end_a``
     - a status completion is chosen only after the read has ended
   * - ``status_first_end_a``
     - its status is that of the read's first end
   * - ``data_before_end_a``
     - the last piece is never the final choice of an ended read
   * - ``final_within_bound_a``
     - in a fair run, a watched read gets its final choice within 962 cycles of its take (at least one)

The harness takes host reads only. The induction uses these invariants: the active flag equals the reference's open flag, the end flag and the kept status agree with the reference while the read is open, an end waits exactly while the read is open and ended, and no entry carries the engine-read mark (which would keep it open through a requester link down). A fair run is picked by a free constant. In a fair run the last piece of the watched read is committed, or an end arrives for it, within 704 cycles of its take, and an ended read is chosen within 256 cycles. The bound is 704 + 256 + 2 cycles, and two more invariants carry it: an open read that has not ended is at most 704 cycles old, and an ended one is at most 705 cycles older than the time its end has waited. The 256 cycles cover a status job that waits for the job in the completion buffer to leave, which takes at most 238 cycles (below). The 704 cycles are the sum that the tag-table bound and the splitter bound must fit in.

Splitter
~~~~~~~~

The harness follows one read, picked freely as it is taken, and records its byte range and the next byte that a sub-request must start at. Every sub-request of it starts at that byte (``sub_start_a``), ends after its start and no later than the read's end (``sub_stop_a``), is the last exactly when it ends at the read's end (``sub_last_a``), ends on a DW boundary unless it is the last (``sub_aligned_a``), stays in one 256-byte completion slot (``sub_slot_a``), and has the address and length of its byte range (``sub_header_a``). The range itself is not empty and ends within 4 KiB (``range_a``). A read has fewer than 32 sub-requests (``pieces_max_a``), and in a fair run, where the read tracker issues a sub-request of the split read within 4 cycles, the last one is issued within 160 cycles of the take (``last_within_bound_a``). The induction uses the splitter's cursor and end against the recorded ones, and the cursor of a read with ``n`` sub-requests issued, which lies on a 128-byte boundary at or above ``128 n``.

Completion buffer
~~~~~~~~~~~~~~~~~

The harness drives gva_cpl_buf with free lines, jobs, origins, passes, discards and TX ready under the assumptions above, and follows one job, picked freely as it is taken. Because the origin tag of the watched job carries bit 7 and the jobs after it carry bit 6, every header on the TX port tells which job it belongs to, and the data beats belong to the header before them. The assertions are:

.. list-table:: Completion buffer assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``header_once_a``
     - the watched header leaves once, and never after the job was dropped by a discard
   * - ``header_released_a``
     - a held job's header leaves only after its pass
   * - ``line_in_watched_a``, ``line_count_a``, ``line_not_early_a``
     - the watched job's data beats follow its header, and the last of exactly as many beats as the job has lines carries ``eop``
   * - ``earlier_before_a``
     - no header of an earlier job leaves after the watched header
   * - ``header_fields_a``
     - the header carries the job's status, kind, byte count, lower address, length, stamp and the origin's requester ID and tag
   * - ``final_kind_a``
     - the completion is final by the header rule of the Reads section exactly when its job is a status job or stops at the read's end
   * - ``leaves_within_bound_a``
     - in a fair run, the watched job's last beat leaves within 238 cycles of its take, unless a discard drops it

In a fair run TX never refuses for two cycles in a row, a held job gets its pass or its discard within 4 cycles of its take, and writes in consecutive cycles go to different banks, as the lines of one completion do. The bound comes from two counters: the steps of the watched job (a beat issued into the output register or taken by TX, at most 34 for the 17 beats of a 256-byte job) and the cycles since its last step, which stay below 7. The induction then needs the age to be at most 7 times the steps plus the cycles since the last step.

The other invariants place the watched job in the buffer: in the buffer's job register with its recorded fields while its header waits or its lines are read, as a header in the output register with its recorded fields and hold, or as lines whose count, together with the lines issued and a line prepared behind a held header, matches the beats that have left. A held job is never a status job, its header waits in the output register until its pass, and a prepared line sits one line past the first. A status job in the buffer's job register still has its header to issue, the line index stays between the job's first and last line, and no job or header of an earlier job remains once the watched header has left.

Connections
~~~~~~~~~~~

``gva_np_request_glue`` builds gva_read_dir at 4 tags and 64-byte records with sealed reads and every input free, with no assumption, and asserts the rules of the table above at the ports of gva_np_request, gva_np_split and gva_cpl_buf. It also asserts that a chosen job never overwrites one that waits in the job register of gva_np_select (``job_kept_a``) and that a discard drops only the held job (``discard_held_a``), so every final choice of the request table reaches the buffer. Most rules follow from the logic between the units in a single cycle. The held-job rules need four invariants: the buffer's hold flag is set exactly while a held job taken by the buffer waits, a held job in the job register belongs to a prepared piece that the buffer does not hold, the buffer holds a job only while the prepared piece waits and the job register is empty, and a waiting prepared piece is either held in the job register or held by the buffer. The rule that a piece is committed only for an open read needs the tag table's invariants, so it is left to the tag-table proof. A copy of this harness with that rule added as an assertion passed a ``bmc`` search of 24 steps.

The same harness proves the rules of gva_np_track that the tag-table proof assumes:

.. list-table:: Connection rules for the tag table
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``issue_free_a``
     - an issue takes a free tag, with the invariant that the tag the walker holds stays free (``hold_free_a``)
   * - ``issue_alone_tag_a``
     - an issue never comes with a reissue
   * - ``split_attached_open_a``
     - a sub-request of the splitter that is issued attached belongs to a read that is active and not ended
   * - ``prep_alone_a``
     - nothing is chosen while a prepared piece waits
   * - ``prep_commit_open_a``
     - a prepared piece is committed only while the read it was picked for is active and not ended

A walker issue that is attached for a read that is not open is not excluded by this harness, because the induction step finds the walker holding a step of an inactive read. That rule needs the walker's invariants and belongs to the walker proof.

Job ranges of plain reads
~~~~~~~~~~~~~~~~~~~~~~~~~

``gva_np_request_range`` builds gva_read_dir like the connection harness, but without sealed reads and with host reads only. It assumes that a read from the requester never crosses 4 KiB and that the read stays offered, with the same descriptor, until it is taken, as the head of the NP ingress queue does. The splitter reads the head descriptor while it splits (the engine mark and the read's end for a joined engine read), so without the second assumption a host read whose offer dropped could be split as an engine read. It proves that every data job offered to the buffer starts before its stop and lies in one 256-byte block (``job_in_block_a``). The induction uses four invariants: the splitter's cursor lies below the end of its read, which is within 4 KiB, the piece of every waiting tag lies inside its block and straddles the block's middle exactly when the tag's straddle flag is set, a tag that has sent its first half straddles, and the piece read for a data job in the job register lies inside its block and straddles when the job is a half. Four more invariants keep out the copy engine's state: a read being split is a host read that is still offered, and no request entry, no tag and no joined first half belongs to an engine read. The rules that relate a job's stop to its read's end would need the origin of the job's read to match the tag that the piece was read for. That needs the tag table's chain invariants, because the induction step finds the last piece of a read committed while another tag of the same read still waits attached, so it is not proven here.

Simulation checkers
~~~~~~~~~~~~~~~~~~~

The same rules are concurrent SVA in two checker files, bound in the ``read_dir``, ``read_sealed`` and ``read_sealed_formal`` unit tests. ``gva_np_request_final_sva`` holds the request-table checker, bound to every gva_np_request, and the splitter checker ``gva_np_split_final_sva``, bound to every gva_np_split. ``gva_cpl_buf_final_sva`` is bound to every gva_cpl_buf. The checkers follow every entry, read and job instead of one watched one, and they also assert the assumptions of the proofs, so the simulator checks the rules that no proof discharges (``a_commit_open``, ``a_job_in_block``, ``a_job_stop_aligned`` and ``a_origin_page``). Their bounded-response checks use wide bounds, because a testbench may hold TX ready low or wait for a verdict for long: an ended read is chosen within 4,096 cycles, a job that is not held has its header leave within 4,096 cycles, and a split read gets its next sub-request within 1,048,576 cycles. ``make test ONLY='^read_' BUILD=build SIMULATORS=sim`` passes with the checkers bound, and a copy of each checker with one assertion inverted fails in ``read_dir``.

Sealed walker
-------------

The sealed walker's part of the read property is proven on gva_np_seal_walk alone, with its metadata groups (gva_np_seal_groups), at 4 tags and 64-byte records, where the walker holds 2 reads and 2 metadata groups. The proof ``gva_np_seal_walk_retire`` shows that every sealed read the walker takes retires exactly once, that every record start is closed exactly once, that no step of a read is issued in the cycle of its end or of a source of its end, or later, that metadata groups never hold every tag (review row T4), and that the walker keeps making progress in fair runs. The walker's inputs are free apart from the assumptions below, and its outputs are read only by the harness. The harness adds a free end port (``end_valid`` with ``end_request``), which the walker does not see.

The harness follows four things from the walker's ports. A record start (``npt_rd_record_valid`` and ``rd_npt_record_ready``) opens its tag until the data read of the record leaves (``walk_issue`` with ``READ_DATA``) or the step is dropped (``walk_drop``). The tag table turns exactly this close into the record's release. A metadata read (``walk_issue`` with ``READ_META``) opens its tag until ``meta_done`` names the tag on ``line_tag`` or the read ends (``request_active_q`` low or ``request_ended_q`` high for the read). A take marks the walker entry it fills until that entry retires, which is the walker's own ``retire`` of a valid entry. The take also records the entry's read and engine flag (``take_request`` and ``take_desc.internal``). The read of a taken entry ends with an end on the end port, a completer link fall (``completer_up`` falling) or, unless it is an engine read, a requester link fall (``requester_down``), and the entry stays ended until it is taken again. The read is hit by a source of an end (a completer error or sealed poison on ``end_cpl_valid``, a failing verifier result on ``end_result_valid`` or a timeout on ``end_sweep_valid``, each naming the read), by the completer link being down, or by such a requester link fall. Every end comes with a hit, and a source can also come without an end.

.. list-table:: Walker assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``take_free_a``, ``retire_taken_a``
     - a read is taken only into an entry that holds none, and only a taken read retires, so each read retires exactly once
   * - ``record_once_a``
     - a tag gets no second record start before the first is closed
   * - ``data_started_a``, ``drop_started_a``
     - a data read or a drop closes an open record start of its tag, or the start in the same cycle, and never both
   * - ``issue_live_a``
     - nothing is issued for a read that has ended or is no longer active
   * - ``end_issue_a``
     - no step (``walk_issue`` or ``walk_reissue``) of an entry's read is issued in a cycle with its end or a hit on it, or in any cycle after its end until the entry is taken again, so no host read of an ended sealed read is issued
   * - ``meta_free_tag_a``, ``meta_tags_a``
     - a metadata read never takes an open metadata tag, and at most 2 of the 4 tags are open metadata tags at once
   * - ``step_bound_a``
     - in a fair run, a picked step is issued, cancelled or dropped within 6 cycles
   * - ``enabled_a``
     - with the completer link up, only a pending step, a metadata group in flight, the verify spacing or the lack of a free tag keeps the walker from picking a step or retiring a read
   * - ``progress_a``
     - in a fair run, while the walker holds a read, it issues, cancels or drops a step or retires a read at least once in every 55 cycles

Neighbours
~~~~~~~~~~

The harness assumes seven things of the walker's neighbours in every run. Each is written so that the neighbour's own proof can assert it, and the simulation checkers named in the composition section check all seven.

.. list-table:: Walker assumptions
   :header-rows: 1
   :widths: 28 22 50

   * - Assumption
     - Neighbour
     - Assertion that must discharge it
   * - ``take`` only while ``take_room`` is high
     - read tracker (gva_np_track)
     - ``take_walk`` implies ``walk_room``, which holds by the term ``walk_room`` in ``take_keep``
   * - a taken read has ``take_byte_start`` below ``take_byte_end`` and ``take_byte_end`` at most 4,096
     - splitter (gva_np_split)
     - the byte range of a read at the queue head is not empty and stays inside its page
   * - ``tag_any`` implies that ``tag_next`` is no metadata tag still waiting for its last line for a live read
     - tag table (gva_np_tags)
     - a free tag (``walk_open``) is never a tag issued as ``READ_META`` without a ``meta_done`` since, while its read has not ended
   * - ``meta_done`` implies that ``line_tag`` is such a waiting metadata tag
     - tag table (gva_np_tags)
     - ``meta_done`` is raised only for a live metadata tag, at most once per issue
   * - ``requester_down`` is never high in two cycles in a row
     - read tracker (gva_np_track)
     - ``requester_down`` is a fall of the requester link status
   * - an end on the end port comes with a source that names ``end_request`` in the same cycle, or with ``completer_up`` low
     - read tracker (gva_np_track)
     - every end has a completer error or sealed poison, a failing result of a live tag or a timeout of its read, or is an end at issue, which needs the completer link down
   * - an end or a link fall of a taken entry's read, while the read is open (``request_active_q`` high and ``request_ended_q`` low), is followed in the next cycle by ``request_ended_q`` high or ``request_active_q`` low for the read
     - request table (gva_np_request)
     - an end or a completer link down ends an open read unless its last piece is chosen in that cycle, which closes it, and a requester link down closes every read that is not an engine read

The two rules of the tag table are stated over the read's end as the walker sees it (``request_active_q`` and ``request_ended_q``). The walker sees an end in the request table only from the next cycle, and the last rule lets the harness follow an end from its own cycle until the entry retires. The composition section names the assertions that discharge these rules. The first two rules, the requester link fall and the source of an end are discharged by no proof.

Fair runs
~~~~~~~~~

A free constant picks fair runs, and the bounds are checked in fair runs only, while every other assertion holds in every run. In a fair run:

- ``txo_room`` and ``rd_npt_record_ready`` are never low for two cycles in a row;
- the completer link stays up;
- ``tag_any`` is high at least once in every 16 cycles;
- while a metadata group of a live read is in flight, ``meta_done`` comes at least once in every 16 cycles;
- a source hits a taken read only with its end.

Ends with their sources and requester link falls stay free in fair runs. A source without an end holds a step for a cycle, and with such sources allowed in fair runs, even never in two cycles in a row, ``step_bound_a`` fails at step 20, so the step bound of 6 cycles does not cover them. The first two rules come from the fair runs of the whole-path harness (TX takes an offer within two cycles and the verifier never stalls for two cycles). The last two are bounded responses that the tag table's proof must give: a free tag within 16 cycles, which needs the tag table's bound on a tag's life and T4, which keeps at least half the tags out of metadata, and the last line of a metadata group within 16 cycles of the previous one, which needs the completer or the timeout. The verify spacing holds new data reads for at most 19 cycles at 64-byte records. The progress bound is the sum of these waits: the groups in flight arrive within 32 cycles and the spacing lapses within 19, so a step is picked within 32 + 16 cycles of the last progress and resolved within 6 more, which the harness checks as 55.

The progress bound is global. A read with ``n`` records takes ``n`` data steps and at most ``n / 4 + 2`` metadata steps, and metadata of the other entry can go ahead of its data, so a bound on one read's retirement is left to the paper argument that each of the walker's two reads has a finite number of steps and the oldest read is served first in each kind of step. It is not proven with a counter.

Induction invariants
~~~~~~~~~~~~~~~~~~~~

The ``prove`` task closes by k-induction with smtbmc and Bitwuzla over 8 steps, with these invariants asserted beside the properties.

.. list-table:: Walker induction invariants
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Invariant
   * - Shadow state
     - The open record start is the pending data step after its start, the taken entries are the valid ones, and the open metadata tags are exactly the tags of the groups in flight, each of a distinct tag and recorded with the read of its entry.
   * - Ends
     - The read and engine flag recorded for each entry equal the walker's own (``request_q`` and ``internal_q``). A valid entry that has ended shows its end in the request table, so it retires in that cycle, and a pending step of an ended entry has ended (``pend_ended``).
   * - Entry counters
     - A valid entry holds 1 to 64 records. Its data pointer lies between the first record of its current group and the metadata pointer, which lies at or below the record count. Both the metadata pointer and the current group start at the first record, at a block boundary of 8 (4 at a max read request size of 128 bytes) or at the end of the read, and the current group's metadata has been read unless it starts at the metadata pointer.
   * - Groups
     - A valid slot belongs to a valid entry, starts at a group boundary between the entry's current group and its metadata pointer, and ends at or below that pointer. A group in flight lies at or after the data pointer. Two slots of one entry start at different records. The current group and the one after it have slots whenever their metadata has been read, and no third group is read ahead.
   * - Order and steps
     - No entry is ahead of itself, and of two valid entries exactly one is ahead of the other. A pending step that has not ended belongs to a valid entry. A pending metadata step reads the metadata pointer into a free slot with a tag that is not open, and its count ends at the group boundary. A pending data step reads the data pointer from the arrived slot of the current group, and its group-end flag says whether the record ends the group. No second half is pending or looked up, since 64-byte records are read whole.
   * - Waits
     - The verify spacing counter stays below 20. With no step pending and no progress, the cycles since the last progress are at most 19 minus the spacing counter while it runs, at most the metadata wait of the groups still to arrive plus the current metadata gap while groups are in flight, and at most 32 plus the cycles without a free tag once neither holds. With a step pending they are at most 48 plus the step's age.

Reach and result
~~~~~~~~~~~~~~~~

The ``cover`` task reaches a retire at step 6, a step that TX would take held in the cycle of its read's end, once by the end port (``end_held_c``) and once by a requester link fall (``fall_held_c``), and held by a source without an end (``source_held_c``), at step 8, a record start and two open metadata tags at step 14, a drop at step 16, a second record start after a data read at step 18, a data read in a fair run at step 18, and 12 idle cycles in a fair run at step 30. The ``bmc`` task runs abc ``bmc3`` to 60 steps (28 cycles), because smtbmc did not finish 40 steps within 300 s. A run of the ``bmc`` task with the progress bound lowered to 12 cycles failed ``progress_a`` at step 30. On copies of the walker with the ended check of ``issue_go`` inverted, or with the group hit of ``gva_np_seal_groups`` never set, the ``bmc`` task failed ``issue_live_a`` at step 8 and ``enabled_a`` at step 12, and the ``prove`` task did not pass. On copies of the walker with the hold of ``issue_go`` in the cycle of an end or a hit (``pend_end_now``) removed, with its completer error, failing result, timeout or completer link term left out, or with its engine flag inverted, the ``bmc`` task fails ``end_issue_a`` at step 8.

``gva_np_seal_walk_sva`` holds the same properties as concurrent SVA and is bound to the walker in the sealed read-path testbenches (``read_sealed``, ``read_sealed_vlt`` and ``read_sealed_formal``). Its ``a_no_issue_after_end`` is ``end_issue_a``, with the end taken from the request table instead of the end port, and ``a_requester_fall`` is the rule on requester link falls above. Its ``a_step_resolves`` is the simulation form of the step bound: a pending step is resolved in the first cycle in which TX has room and the verifier takes a record start. Its ``a_enabled`` also lets a read in halves wait for the first half of a record, which only larger records have.

Sealed path
-----------

Three rules of the sealed path are checked on gva_keys and gva_seal_inbound: record counters are never reused and never wrap, no inbound sealed beat leaves before its tag check has passed, and a hold buffer is zero before it is reused. All three are proven. The counter proof was also run on a copy with the increment of an allocation removed, and its ``prove`` task did not pass (the induction step failed on ``counter_raised_a``).

Sizes
~~~~~

Every sealed-path proof builds its unit at the formal sizes, passed as the unit's parameters: 2 contexts (``NUM_CONTEXTS``), 2 hold buffers (``NUM_HOLD_BUFFERS``) and 64-byte records (``RECORD_BYTES``). At 64-byte records a hold buffer is two 256-bit words, one in each bank, so the post-reset scrub of gva_seal_inbound takes 2 cycles and a record arrives in 4 data beats. The context number on the ports of gva_seal_inbound keeps its product width, and the harnesses leave it free.

The AES engine and GHASH are cut at the ports of both units, and the key store at the ports of gva_seal_inbound, because none of the three rules depends on the cipher. Their results are free under the interface rules that each section gives.

Two RAM models with one watched word replace the RAM wrappers in the counter and scrub proofs: ``gva_ram_1r1w_watched.sv`` and ``gva_ram_sp_watched.sv``. The counter proof uses ``gva_ram_sp_free.sv`` for the key store and the H store instead, which keeps nothing and returns free data on every read, because the counter rules do not depend on keys or hash keys. Each watched store keeps one word, at an address that is picked freely at the start and then held, and every read of another address returns free data. A check that holds for the watched word therefore holds for every word, and the unwatched words cannot hide a fault because their reads are unconstrained. read_slang drops the ``anyconst`` attribute, so the watched address is a flop without reset that holds its initial value.

The release proof uses the exact models of the plain-path proofs instead (``gva_ram_1r1w_abstract.sv`` and ``gva_ram_sp_abstract.sv``). The ticket queue, the verify queue and the E(K,J0) store of gva_seal_inbound are register files, and their induction invariants must see every queued entry, not one watched word. The hold buffer banks, which are single-port stores of 256-bit words, and the two-port stores one bus beat wide return free data, because the release rule does not depend on payload.

Record counters
~~~~~~~~~~~~~~~

The harness drives gva_keys with free lookups from all three clients, free register requests, a free key port, free engine responses and a free link. Every context number on the inputs lies below 2, and each client waits for the result of its lookup before it offers the next one. The AES engine is cut at the unit's ports, because the property does not depend on the cipher. Its key-store reads, its request ready and its results are free, and the harness assumes only what its interface promises to the key load: a result with the load tag comes only for a load request that the engine has taken and not yet answered, and at most three are open. The harness keeps the operation and context of each accepted lookup, so it knows which result answers an allocation. The lookup pipeline and the counter table sit in gva_keys_lookup, one of the modules that gva_keys is split into (with gva_keys_registers and gva_keys_grace), and the proof reads all of them with gva_keys_holds and gva_keys_loader. The counter table watches one context, and the checks apply to that context:

.. list-table:: Record counter assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``allocate_below_limit_a``
     - an allocation with status ``LOOKUP_OK`` returns a counter below ``SEAL_LIMIT``
   * - ``allocate_new_a``
     - it returns a counter above the one of the previous allocation, so no (context, counter) pair is returned twice
   * - ``allocate_initialized_a``
     - it comes after the post-reset sweep has cleared the counter
   * - ``counter_raised_a``
     - every write of the counter, by an allocation or a restore, stores a value above the stored one, so the counter never decreases, never passes from 2^64-1 to 0, and a restore never lowers it
   * - ``counter_cleared_once_a``
     - the sweep clears the counter only once after reset

Together these rules say that a context never seals two records under one counter, so it never uses one key and IV pair twice, whatever keys are loaded into it, and that no counter wraps. Two contexts loaded with the same key and salt are outside the property, because keeping them apart is the key manager's task.

The ``cover`` task shows which depth the ``bmc`` task needs. It asks for an allocation of the watched context, and for a second one after that context has been zeroized and a key reloaded. The first is reached at step 26 (11 cycles after reset) and the second at step 46 (21 cycles), in about 5 minutes, so the ``bmc`` depth of 32 steps (14 cycles) covers a key load and the first allocation. The reload after a zeroize is left to the ``prove`` task, which closes the property for every depth. The cover task narrows the inputs under ``GUIDE_COVER`` (no verifier lookups or releases, no tick or engine reads, the link up, zero keys and engine results, whole-word register writes) so that its search ends in minutes. A trace under these assumptions is also a trace of the free harness.

The induction uses these invariants. While the reset sweep runs, the loader is in its sweep state with the pipeline empty, and the watched context has been cleared exactly when the sweep index has passed it. The last counter handed out is below the stored counter. A step of the watched context in stage 2 carries the stored counter as its table read data. A register access is alone in the pipeline, and stage 1 never holds the context that stage 2 writes. Each lookup in stages 1 and 2 belongs to a different client, matches the operation and context that the harness recorded for it, and the clients with a lookup open are exactly those in the pipeline.

Tag check before release
~~~~~~~~~~~~~~~~~~~~~~~~

The harness drives gva_seal_inbound with free TLPs from rx_parse, free link, tick, zeroize, quarantine and mark-restore inputs, and free output ready. The engines follow their interface rules with free data: the AES engine answers every request exactly 16 cycles later with the request's tag and a free block and slot-valid bit, GHASH gives exactly one result two cycles after each last block with a free ``match``, and the key store answers each lookup once after any delay. The buffer of each GHASH result is the buffer being hashed when its last block was taken. The anti-replay entries are 128 bits wide, one bus beat, so the proof's RAM model returns free data for them and every anti-replay check reads a free entry. The release rule does not depend on the outcome of the check.

The harness keeps one bit per buffer that is set when the latest GHASH result of that buffer matched and cleared when the buffer is allocated. Plain TLPs and markers leave through the same output register as releases, so the harness marks each beat as it is loaded into that register and takes the buffer of a release from the head ticket, which is the buffer that the release reads. A release passes when the bit of its buffer was set as its header was loaded and is still set as each later beat is loaded, which also shows that the buffer was not reallocated in between. The result travels with the beat, because a buffer can be scrubbed and reused while the last beat of its release still waits for ready. ``release_passed_a`` asserts that every release beat on ``seal_txo``, header included, has passed.

The ``prove`` task runs k-induction over 4 steps with the invariants below. The harness numbers records in close order (modulo 8, which is more than the records that 2 buffers can hold) and keeps the buffer of each number, the number of each buffer and the number of each ticket.

.. list-table:: Release induction invariants
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Invariant
   * - Record order
     - The decided FIFO, the result register, the hash stage, the prepare stage and the verify queue hold consecutive numbers from the next number to be released up to the number of closes, and each holds the buffer of its number, which is closed. The number of closed buffers equals the number of records in flight.
   * - Tickets
     - The head ticket carries the next number to be released, each ticket carries the number of the one before plus its release bit, and the last one plus its release bit gives the number of closes. A release ticket holds the buffer of its number.
   * - Tag result
     - A GHASH result in flight belongs to the record in the result register, which waits for it. A record past its tag check with a match, or accepted, has its buffer bit set, and so has every decided record marked for release.
   * - Release
     - While a release runs, the head ticket and the head decided record are both marked for release, and after the header the header's bit was set.
   * - Scrub and intake
     - The scrub engine works on a buffer in the scrub state, nothing is in flight during the post-reset scrub, and a metadata unit that reaches its second beat has a buffer.
   * - Queues
     - Pointers and counts of the ticket queue, the decided FIFO and the verify queue agree. The ticket and verify queues keep their head in a register, which is full whenever the register file holds an entry, so the count of each is its stored count plus its head bit.
   * - E(K,J0)
     - The J0 responses in the AES pipeline, in the E(K,J0) register file and at its head add up to the records in the hash stage and the held prepare stage, so the two-entry store never overflows.

At the product's sizes (16 buffers, 256-byte records) the induction step with the same invariants did not return within 600 s with bitwuzla, yices or boolector. At the formal sizes it passes. The first release beat leaves at step 82 (39 cycles after reset, ``release_c``), after the post-reset scrub, 4 data and 2 metadata beats, the hash of the record, the anti-replay check and the keystream latency, so the ``bmc`` task runs abc ``bmc3`` to 100 steps (48 cycles). The ``cover`` task narrows the inputs under ``GUIDE_COVER`` (link up, no tick, zeroize, quarantine or mark restore, every engine and TX ready, key results at once and matching tags) so that its search ends in minutes. A trace under these assumptions is also a trace of the free harness.

Hold buffer scrub
~~~~~~~~~~~~~~~~~

The harness drives gva_seal_inbound with every input free, engine and key responses included, because the scrub does not depend on them. The two bank models watch the same address, so they hold the word of buffer ``b`` in each bank for a free ``b``. ``allocated_zero_a`` asserts that both watched words are zero whenever buffer ``b`` is allocated.

The induction uses these invariants. While the post-reset scrub runs, the intake holds no beat and no buffer scrub is active, and the watched words are zero once the scrub address has passed them. After the post-reset scrub, the watched words are zero while buffer ``b`` is free. The buffer that the scrub engine works on is in the scrub state, and while it is buffer ``b``, the watched word of each bank is zero once that bank's scrub count has passed it.

The watched buffer is first allocated at step 10 (``allocate_c``) and allocated again after it was freed and scrubbed at step 18 (``reuse_c``, 7 cycles after reset), so the ``bmc`` depth of 30 steps (13 cycles) covers a reuse.

Simulation checkers
~~~~~~~~~~~~~~~~~~~

The same properties are concurrent SVA in bound checkers, so that the unit and top-level testbenches check them for every context and buffer. ``gva_keys_sva`` holds the counter rules (``a_allocate_below_limit``, ``a_allocate_increasing`` and ``a_counter_monotonic``), and ``gva_seal_inbound_sva`` holds the scrub rule (``a_allocated_zero``). ``gva_seal_inbound_formal_sva`` holds the release rule (``a_release_after_tag``) in the form of the harness. It takes the hold buffer count of the stage it is bound to, so it also runs in the ``seal_in_formal`` unit test at the formal sizes.

Composition of the read property
--------------------------------

The property of the Reads section, every forwarded read gets exactly one final completion through timeout and link down, is split into four parts, the tag table, the request table with its splitter and connections, the completion buffer and the sealed walker. Each part is checked by unbounded proofs at the formal sizes, the tag table by three of them, and the whole-path harness keeps its bounded search:

.. list-table:: Parts of the read property
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - What it shows
   * - ``gva_np_tags_final``
     - Every issued sub-request tag ends exactly once, by its last completion, an error completion, the timeout sweep or a link down, a late completion of an ended tag is dropped by its generation, and in a fair run a tag waits for data at most the timeout plus 9 cycles.
   * - ``gva_np_tags_open``
     - Under the request table's flag rules, attached issues and the order of a read's last piece, the read of every attached waiting tag is open, so the tag table chooses pieces only for open reads and every data tag sends its release.
   * - ``gva_np_tags_intake``
     - The completion intake accepts a completion only against the tag lookup of its header and check, and commits one line end for each accepted data completion, which the tag table's proof assumes.
   * - ``gva_np_request_*``
     - A read taken by the request table (with the intake and the splitter as needed) ends exactly once, when its last sub-request ends or its first error or abort arrives, and hands exactly one final completion to the completion buffer.
   * - ``gva_cpl_buf_final``
     - Each read's final completion leaves exactly once, and nothing of the read leaves after it.
   * - ``gva_np_seal_walk_retire``
     - Each taken sealed read retires exactly once, each record start gets exactly one release, and metadata groups never hold every tag.
   * - ``gva_read_dir_final``
     - The whole read path from the requester's read to the completion on TX, searched by ``bmc`` to 32 steps (14 cycles), which reach link-down answers and timeouts. It has no ``prove`` task.

The parts chain along the read path. A read is taken into the request table, the splitter or the walker issues its sub-requests on tags, the tag table ends each tag once and reports the end to the request table (its last piece through ``select_request_done``, an error through the intake, a timeout through ``sweep_end``), the request table turns the first end or the last piece into exactly one final choice, which passes through the job register of gva_np_select to the completion buffer, and the buffer sends it once as the read's final completion. Because the tag table chooses pieces only for an open read and the request table closes the read at its final choice, nothing of the read is chosen after its final job, and the buffer sends jobs in the order they were taken. At most one final completion follows from the request and completion-buffer parts. At least one follows from the bounds. The tag table bounds the wait for data of every sub-request, the request table's bound assumes that its last piece or an end comes within its fairness bound, and the completion buffer's bound assumes that TX takes what it offers.

Each part's assumptions about a neighbour are discharged by assertions of another part as follows. An entry marked open is not yet discharged by any proof and is checked in simulation only, by the named checker.

.. list-table:: Assumptions and the assertions that discharge them
   :header-rows: 1
   :widths: 22 38 40

   * - Part
     - Assumption
     - Discharged by
   * - tag table
     - an issue takes a free tag and never comes with a reissue
     - ``issue_free_a`` (with its invariant ``hold_free_a``) and ``issue_alone_tag_a`` of ``gva_np_request_glue``, which builds the whole read path with free inputs
   * - tag table
     - a reissue comes only for a done first-half tag
     - the record size at the formal sizes, where gva_np_issue never sets ``issue_halves`` (open at the product size, where ``a_reissue_waiting`` of ``gva_np_track_sva`` checks part of it in simulation)
   * - tag table
     - an accepted completion was open at its header and is live at its check, data and error never together
     - ``accept_alone_a`` and ``accept_checked_a`` of ``gva_np_tags_intake``
   * - tag table
     - a completion is accepted only after the previous line commit, and each accepted data completion gets one line commit with its tag and generation
     - ``accept_after_commit_a`` and ``commit_owed_a`` of ``gva_np_tags_intake``
   * - intake rules
     - completions arrive well framed, a header starting each, alone exactly when it carries no data
     - open, because rx_parse is in no part (the whole-path harness assumes the same framing)
   * - tag table
     - a prepared piece is committed only while its tag has kept waiting since the pick, and nothing else is chosen meanwhile
     - ``prep_alone_a`` of ``gva_np_request_glue`` for nothing else being chosen, and ``prep_commit_waiting_a`` of ``gva_np_tags_open`` for the commit, under the open read assumptions of that proof
   * - request table
     - the last piece is done only with a commit (``done_with_commit_m``)
     - ``done_with_commit_a`` of ``gva_np_tags_final``, and the assertion of the same name in ``gva_np_request_glue``
   * - request table
     - a piece is committed only for an open read (``commit_open_m``)
     - for pieces that the tag table chooses, ``commit_open_a`` of ``gva_np_tags_open``, under the open read assumptions of that proof. Of these, the walker's attached issues are proved at the walker's ports (``issue_live_a`` and ``end_issue_a`` of ``gva_np_seal_walk_retire``), and open are the detach rule and the issue mux of gva_np_issue, the error end of the end mux and the rule that the last piece of a read is chosen only when no other tag of it waits attached (``a_attached_issue_open``, ``a_error_ends_read`` and ``a_last_alone`` of ``gva_np_tags_final_sva`` check them in simulation). Prepared pieces are covered by ``prep_commit_open_a`` of ``gva_np_request_glue``.
   * - request table
     - the last piece or an end comes within its fairness bound (``finish_fair_m``)
     - for the wait for data, ``answer_within_bound_a`` of ``gva_np_tags_final`` with ``sweep_open_a`` and ``sweep_request_a`` (a timed-out tag ends its own read), which bound it at the timeout plus 9 cycles, at most 16 cycles at the formal timeouts, and for the choice of a ready piece ``chosen_within_bound_a`` (10 cycles). Open are the waits for a free tag, the passing of the chain's head and the verifier's pass, and so whether all of these fit in the request table's bounds of 704 and 256 cycles.
   * - request table
     - reads are taken into free entries, status completions only for a waiting end and never with a commit, ends with UR or CA
     - ``take_free_a``, ``end_pending_a``, ``end_alone_a`` and ``end_status_a`` of ``gva_np_request_glue``
   * - walker
     - no tag whose metadata lines are still awaited for a live read is offered for a new sub-request
     - ``issue_free_a`` of ``gva_np_request_glue`` (only free tags are offered) with ``wait_by_issue_a`` and ``end_cause_a`` of ``gva_np_tags_final`` (a metadata tag of a read that has not ended waits until its last line)
   * - walker
     - the last metadata line is reported only for such a tag
     - ``meta_done_live_a`` of ``gva_np_tags_final``
   * - walker
     - in fair runs a free tag and the last metadata line come within the walker's bounds, and a source hits a walker read only with its end
     - open, because the tag table bounds only the wait for data, and a tag frees when its piece is chosen. A source comes without an end when it loses the end port or is a completer error on a detached tag, and each such source can hold a step for a cycle, which the walker's step bound does not allow for
   * - walker
     - a requester link fall lasts one cycle
     - open, because no part asserts the edge flop of gva_np_track that makes it (``a_requester_fall`` of ``gva_np_seal_walk_sva`` checks it in simulation)
   * - walker
     - an end on the end port comes with a source of its read in the same cycle, or while the completer link is down
     - open, because the end port of gva_np_select is in no part (``a_end_source`` of ``gva_np_track_sva`` checks it in simulation)
   * - walker
     - the request table shows the end of an open read of a taken entry, by the end port or a link fall, from the next cycle
     - for host reads, the reference of ``gva_np_request_final`` (``active_open_a`` and ``ended_flag_a``), which takes host reads only. Open are engine reads and the match of the walker's read and engine flag with the request table's entry (``a_end_closes`` of ``gva_np_tags_final_sva`` and ``a_requester_closes`` of ``gva_np_request_final_sva`` check the request table's side in simulation)
   * - tag table
     - a data read of a record is never issued detached
     - ``end_issue_a`` of ``gva_np_seal_walk_retire`` for the walker's steps at its ports, under the assumptions of that proof, and open for the detach rule and the issue mux of gva_np_issue, which mark a sub-request detached by the read that the walker names (``a_walk_issue_attached`` of ``gva_np_track_sva`` and ``a_data_issue_attached`` of ``gva_np_tags_final_sva`` check it in simulation)
   * - tag table
     - an issue never takes a tag whose release is pending, and a drop names a free tag without a pending release that is not issued in the same cycle
     - open, because the masks of gva_np_issue are in no part (``a_issue_unreleased`` and ``a_drop_free`` of ``gva_np_tags_final_sva`` check it in simulation)
   * - walker
     - the release register of the sealed tags, kept in gva_np_tags, sends exactly one release for each record start
     - at most one: ``release_owed_a`` and ``release_once_a`` of ``gva_np_tags_final``. At least one: ``release_armed_a`` of ``gva_np_tags_open`` makes every release pending, under the open read assumptions of that proof and the rule that a data read is never issued detached, and releases leave one per cycle, which no proof bounds.

Not proven
~~~~~~~~~~

The links below are not proven by any part, and a proof of the read property by parts would hold at the formal sizes only under them:

- completions from rx_parse are well framed, because rx_parse is in no part;
- a reissue comes only for a done first-half tag, at the product size, where records are fetched in halves (``a_reissue_waiting`` of ``gva_np_track_sva`` checks part of it);
- gva_np_issue carries the walker's read to the tag table and marks a sub-request detached exactly in a cycle with an end or a link fall of its read, an error completion on an attached tag ends its read in the same cycle, and the last piece of a read is chosen only when no other tag of it waits attached (``a_attached_issue_open``, ``a_error_ends_read`` and ``a_last_alone`` of ``gva_np_tags_final_sva``, and ``a_walk_issue_attached`` of ``gva_np_track_sva``);
- a requester link fall lasts one cycle, every end on the end port comes with a source of its read or while the completer link is down, and the request table shows the end of an engine read from the next cycle, with the walker's read and engine flag matching the table's entry (``a_requester_fall`` of ``gva_np_seal_walk_sva``, ``a_end_source`` of ``gva_np_track_sva`` and ``a_end_closes`` of ``gva_np_tags_final_sva``);
- an issue never takes a tag whose release is pending, and a drop names a free tag without one (``a_issue_unreleased`` and ``a_drop_free``);
- the waits for a free tag, for the head of a read's chain and for the verifier's pass fit in the request table's fairness bounds of 704 and 256 cycles, and lower entries do not keep ending while a higher one waits for its status completion, because ended reads are chosen lowest entry first;
- a free tag and the last line of a metadata group come within the walker's fairness bounds of 16 cycles, and the walker's step bound holds only while no source of an end comes without the end for a walker read, because each such source can hold a step for a cycle;
- a pending release is sent within a bound, because releases leave in index order, one per cycle;
- a data job stops no later than its read's end, at that end or on a DW boundary, and the end lies within 4 KiB, for every read, and a sealed read's data job lies in one 256-byte block (``a_job_in_block``, ``a_job_stop_aligned`` and ``a_origin_page`` of ``gva_cpl_buf_final_sva``);
- a read from the requester never crosses 4 KiB, which the parser enforces by the request rules of the interface specification;
- the TX orderer reports each sub-request once, after its header has left while ``link_up`` was high, every sub-request that it takes is either reported or flushed by a completer link down, except the read header in its output register, which it shows as held from the cycle after the fall until the rise, and a sub-request is issued with the completer link not up only in the cycle of a completer link down (``tb_gva_tx_order`` checks the reports of side H, ``a_sent_link_up``, ``a_held_link_down``, ``a_held_after_fall``, ``a_held_stable`` and ``a_held_queued`` of ``gva_np_tags_final_sva`` the report and hold rules, and ``a_issue_down_edge`` the issue rule);
- the walker takes a read only while it has room, and only with a byte range that is not empty and stays inside its page (``gva_np_seal_walk_sva``).

The simulator's checkers named above assert these links in the unit and top-level tests. The whole-path ``bmc`` task of ``gva_read_dir_final`` checks the property itself with the links as the RTL makes them, to 32 steps (14 cycles).

Abstractions
------------

The plain-path proofs replace the RAM wrappers with ``gva_ram_1r1w_abstract.sv`` and ``gva_ram_sp_abstract.sv``. A store one bus beat wide returns free data on every read, because it only holds payload, which no property reads. Every other store is an exact flop array of its real depth and width, so the TX request queue and the read tables behave as in the RTL. The whole-path read harness and the connection harnesses cut the sealed-read verifier at its ports as described above, and no other part of gva_tx_order or gva_read_dir is cut or replaced. Each of the other read-path proofs builds its own unit alone and leaves the unit's neighbours free under the assumptions that its section lists.

Faults found by the proofs
--------------------------

The harnesses found three faults in the RTL, and all three are fixed. The ``bmc`` depths above are deeper than every counterexample was.

The TX proof found an interrupt request raised while a posted TLP of an earlier number was still in the TX output queue (``irq_after_posted_a`` at step 15). A number that ended with a retire marker, or with a write retired by ``nullify``, after an earlier TLP of the same number advanced ``txo_pnum_done`` at once. The orderer now holds the posted-number count back until every posted TLP of a number has left TX.

The reworked TX harness found a completion that passed a posted write (``completion_after_posted_a`` at step 24 with only the four properties asserted, and an invariant on the room of the output path at step 16 with the invariants). A completion header sat in the output register with TX ready low when the link dropped for one cycle, which left an abort beat pending. After the link came back up, a posted write was issued into the skid register behind the abort, and its data beat then overwrote its header there. The write left TX without a header, and a completion stamped behind it was sent. The fix then counted a pending abort beat as one of the issue stage's two beats. The skid register has since been removed. The issue stage holds its beat while the output register is full, and a pending abort beat takes the output register ahead of the stage. The link-flap test of the unit testbench repeats the case in simulation.

The whole-path read harness found a read that got two final completions (``nothing_after_final_a`` at step 27). The completer link went down while the last successful completion was held by backpressure, and the read path then also ended the read with a Completer Abort. The read path no longer ends a read with an abort in the cycle its last piece is chosen.

Copy engine
-----------

The proof builds gva_copy alone (``gva_copy_final_formal.sv``). The unit has no size parameter: it holds at most 4 descriptors in flight and chooses 8-bit tags of its own, so the formal sizes of the specification do not apply to it and the proof uses the unit as it is. Registers are read and written freely through the forwarding port, and the link status of both sides, the bus master enable, the size settings and the inbound posted number change freely. The paths around the engine are taken by the harness, which keeps the set of open requests by tag, and which answers only as the interface of the copy engine lets each path answer:

- The inbound read path answers an enclave read (a descriptor fetch or a spill source read) only after taking it, with one completion that carries its tag. The completion runs from its header beat to ``eop`` and holds its beat and header until the engine takes them. A header ends its completion exactly when it carries no data, and only a UR or CA completion carries none, which is how the completion buffer sends them.
- cpl_buf(outbound) sends fill completions only for a fill read that rx_parse has taken, with its tag, framed and held in the same way, with the same rule for a header that ends its completion. A completion is final when its status is not SC, it is poisoned, or its byte count (zero meaning 4,096) fits in its payload, and nothing follows the final completion.
- rx_parse refuses only an internal TLP that it has taken whole, once, and ``rxp_copy_refuse_write`` tells whether it was a write.
- The outbound stage reports one outcome for each spill write that rx_parse took whole and did not refuse.
- tx_order(H) reports the metadata write of a spill record once, and only when the record's outcome was ``OUTCOME_SEALED``. tx_order(H) queues that report at the write's last beat, one cycle after which the outbound stage reports the record sealed, so a flush at link down cannot report it first.

The paths are not required to answer, and outcomes may come in any order. A request ends with its final report, and the harness counts its tag as free from the cycle of that report. The checks are:

- ``npt_tag_free_a`` and ``rxp_tag_free_a``: the engine issues an enclave read or an internal TLP only with a tag that no open request holds, so every report ends exactly one request;
- ``status_with_write_a``: the engine counts a status write only in the cycle the write's header enters tx_order(E);
- ``status_address_a``: the status write goes to DW6 of the descriptor at ``COPY_CONSUMER``;
- ``consumer_follows_a``: ``COPY_CONSUMER`` advances by one with each status write and changes otherwise only by a register write;
- ``retire_ended_a``: a descriptor's status write enters tx_order(E) only after every request of its slot has ended.

Together these give every descriptor at most one status write, in ring order, after the end of all its requests, and they give every engine request at most one final report. The other half of the property, that every started descriptor gets its status write unless an enclave link down cancels it, and that the engine takes every report it is given, needs the paths to answer within a bound and runs longer than the search reaches: one spill record alone needs 34 beats on the engine's ports (its 256-byte completion and its write) after its descriptor has been fetched. That half is not checked by this proof, and is left to the unit testbench (``copy``), which requires every descriptor to settle with its status word.

The ``cover`` task reaches a descriptor fetch at step 12, the first spill or fill request and the first status write at step 24 (10 cycles after reset), and a second status write at step 34. It reaches a status write after a spill record's metadata report (``meta_c``) at step 38 (17 cycles), after about 12 minutes of search. The ``bmc`` depth of 30 steps (13 cycles) therefore covers fetches, requests and status writes, but not a status write that follows a spill record's metadata report, and a ``bmc`` task 38 steps deep would run well beyond a few minutes. The ``bmc`` task took 150 s alone. A planted fault, applied to a copy of the RTL, which let the head descriptor retire while its slot still had a request open, failed ``retire_ended_a`` at step 26. The harness has no ``prove`` task and is listed in ``bounded_only.txt``, because k-induction would need invariants for the ring, the slot accounts, the issue stage and both completion paths.

The simulator checks the same five assertions with ``gva_copy_proof_sva``, which is bound to gva_copy in the unit testbench. It keeps the open requests by tag from the ports of the unit and reads the consumer index, the ring settings and the status handshake inside it. The ``copy`` and ``copy_vlt`` unit tests pass with it.
