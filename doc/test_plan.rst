Top-level test plan
===================

The top-level testbench drives the whole bridge (``gva_bridge``) through models of both endpoint controllers and both memories, and checks every TLP that leaves against one transaction-level reference model written from the interface specification. The design's bound checkers run in every test. The AES pipeline checker's request-hold assertion ``a_in_hold`` once fired in ``sealed_in_perf`` while both directions sealed, because the inbound stage replaced a refused keystream request with a J0 request. The inbound stage now keeps a refused request until it is taken, and the checker is bound at the top level again.

Testbench
---------

The testbench top is ``tb_gva_bridge``. It contains two controller models (``gva_tb_ctl``), one per side, and the classes of ``gva_tb_pkg``:

.. list-table:: Testbench parts
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Function
   * - Controller model, RX
     - Injects TLPs with their BAR number, random valid gaps and the link partner's credit rule: posted TLPs only within the PH and PD credits that the controller advertised and the bridge returned, and at most 16 NP requests outstanding. A TLP on offer when reset falls is dropped. A test can have the model offer the first beat of a new TLP while reset is still low.
   * - Controller model, TX
     - Takes beats with random ready gaps, checks the hold rule, header format, length against payload beats, 4 KiB crossing, max payload and max read request size, byte enables and the credit rule of each type. It drives cumulative credit limits that a test can withhold or return after a delay, and advances its own consumption as MSI-X writes would, either at random or by one PH and one PD credit for every interrupt it takes. The credit rule is checked against the own consumption of 16 cycles before the bridge first offered the TLP's first beat. While its link is down the model holds its consumed and own counts at zero and its limits at the initial advertisement, and it counts afresh from there when the link comes up. A TLP taken while the link is down consumes no credit. A nullified TLP is discarded.
   * - Interrupt port
     - Takes vector requests with random ready gaps and checks the hold rule.
   * - Memory models
     - Take forwarded writes and answer forwarded reads with completions split at a read completion boundary of 64 or 128 bytes, after a programmable delay. An address range can be set to answer UR or CA, to poison, or to stay silent. A test can also hold every completion back and release those of one bridge tag ahead of the rest. A memory model whose link is down answers no read.
   * - Reference model
     - Applies the verdict table to each TLP taken on RX and tracks windows, LUT segments, requester tables, counters, the first-error log, doorbells, messages, scratchpads and a shadow image of both memories. It applies a register write at once, except where the order of accesses is open (see Register order).
   * - Scoreboard
     - Compares posted writes in order per flow, completions per request in address order, sub-requests of forwarded reads, interrupts, and the ordering rule. At the end of a test each expectation still open, each TLP still queued at a controller model and each RX credit not returned counts as a failure.
   * - GCM model
     - AES-256 and GHASH written from FIPS-197 and SP 800-38D. It seals a 256-byte record and builds its 32-byte metadata. Every sealed test first checks it against the 64 vectors of the record vector file and fails on any difference, so expected ciphertexts and tags stay tied to the vectors that the Python cryptography package produced.
   * - Key port driver
     - Offers key writes and zeroizes with the valid/ready handshake, hands each transfer to the model, and checks that ready returns within 200 cycles of a key write and 16 cycles of a zeroize while the enclave link is up.
   * - Sealed-read model
     - Follows every enclave read of a sealed segment (``gva_tb_sealed_read``). It predicts the host reads, the plaintext or the one Completer Abort, and the counters, and it answers the host reads with completions that a test can split, reorder, interleave, poison or fail.
   * - Copy engine model
     - Follows the descriptor ring of the copy engine (``gva_tb_copy``) from the ports. It reads each descriptor from the enclave memory image when the bridge fetches it, predicts the outcome of every record, checks spill ciphertext, fill plaintext, status words, the engine's registers and interrupts, and answers the engine's enclave reads from the memory model. See Copy engine.
   * - Record fate checker
     - Takes the enclave's sealed writes of the contexts that a test watches in place of the sealed-path model (``gva_tb_fate``), and follows each record's data and metadata writes on H TX across host link events. See Rollover boundary, metadata fate and sealed-read counts.
   * - Sealed-path model
     - Keeps per context the key slots and their valid bits as the driver wrote them, the active slot, epoch, counter, salts, pending rollover, grace period and quarantine, and the sealed-path registers. For each outbound sealed TLP it applies the precedence table, allocates counters, and predicts the ciphertext TLP and, after a record's last TLP, the metadata write. At the end of every test the host memory image of each sealed byte is compared with the model, and metadata counters of a context must rise strictly.

Running a test
--------------

Every test is selected with ``+test=NAME`` and runs on a fixed seed. From the repository root, with the simulator:

.. code-block:: sh

   <simulator> -f dv/tb/tb.f --top tb_gva_bridge --seed 1 +test=NAME

With Verilator:

.. code-block:: sh

   verilator --binary --timing --assert -f dv/tb/tb.f --top-module tb_gva_bridge -Mdir BUILD
   BUILD/Vtb_gva_bridge +test=NAME +verilator+seed+1

A test prints its progress and ends with ``NAME: N passed, M failed``, where N and M count scoreboard checks. Any mismatch ends the run with ``$fatal``. A cycle watchdog (``+watchdog=CYCLES``, 400,000 by default) ends a hung test with ``$fatal`` after listing what never arrived. ``+fail_limit=N`` sets how many mismatches are shown before the run stops (20 by default).

The ``random_init`` test must be run with the simulator's random initial state applied to ``gva_bridge``.

Every test starts with ``rst_n`` high for 4 cycles, low for 8 cycles and then high again. The reset synchronizer is thus filled with ones before reset falls, so even a random start state sees a falling edge. The check that no output is valid or ready during reset, the controller models and the design's bound checkers start when ``rst_n`` first falls.

A register write takes effect a few cycles after the bridge has taken it. After a test changes a window, a segment or a requester entry, it reads a register of side E back and waits for the completion before it sends a request that relies on the change. The helpers that program windows, segments and requester entries do this for you. A window request that enters before that read-back has completed is reported as a testbench error, because the model would then have applied the change too early.

Tests
-----

.. list-table:: Tests
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it checks
     - Specification section
   * - ``smoke``
     - ``ID`` and ``CAPS`` on both sides, one write and one read each way.
     - Register map, Forwarding
   * - ``plain_writes``
     - Writes of 1 byte up to the max payload size through direct window 0, direct window 1 and the LUT window, both directions, with RX gaps and TX ready gaps.
     - Windows, Forwarding
   * - ``xlate_edges``
     - First and last DW of each direct window and of LUT segments, segment bases with low bits that must be masked, address bits above the window, 3DW and 4DW headers.
     - Windows, Forwarding
   * - ``requester_filter``
     - Requester-ID check with entries that are invalid, read-only and write-only, denied writes and reads, BAR0 never filtered, an entry added at run time.
     - Windows, Request handling
   * - ``malformed``
     - Each malformed rule, a reserved Fmt/Type with and without data (no completion, posted credits back), each unsupported Fmt/Type, locked and unmatched completions, BAR0 of other lengths, BARs 3, 5, 6 and 7, a disabled window, the upper half of the LUT window, invalid and disabled segments, sealed segments (a whole record of host data into a sealed segment is held, which ``HOLD_STATUS`` shows), and a cleared bus master enable. Each case is followed by reads of ``FIRST_ERROR`` and its header, and the counters of both sides are read at the end.
     - Request handling, Sealed windows
   * - ``poisoned``
     - Poisoned writes forwarded with EP set through every plain window.
     - Forwarding
   * - ``mps_split``
     - Every pair of max payload sizes 128, 256 and 512, with full-size writes at several alignments, and the first and last byte enables of each piece.
     - Forwarding
   * - ``reads``
     - Reads of 1, 3, 4, 60, 64, 100, 256, 257, 1000 and 4096 bytes at four alignments, with the egress max read request size from 128 to 4096, requester max payload sizes 128 to 512 and completer RCB 64 and 128.
     - Reads
   * - ``registers``
     - ``LINK_EVENT`` of both sides right after reset (bit 1 set), scratchpads with byte enables and 2-DW accesses, doorbells with masks and interrupts, messages, a doorbell ring and a message whose status bit is already set (each must request the interrupt again), vector registers, counters and their clearing, ``FIRST_ERROR`` and the error interrupt, the host read-only view of its translation block, LUT and requester table, and host writes to enclave-only registers being ignored.
     - Register map, Interrupts, Enclave-only controls
   * - ``collisions``
     - Twelve rounds of each case of the simultaneous-access table: both sides write one scratchpad and read it at once, a doorbell is rung while its status bit is cleared, a message arrives while its status bit is cleared, a counter is cleared beside its event, ``FIRST_ERROR`` is cleared beside an error, and an unexpected completion is followed by a decode error. In every round one side has RX valid gaps (0, 30 or 60 percent), a slow TX (100, 40 or 15 percent ready), up to two register reads queued ahead and a stall of 0 to 5 cycles. The late side alternates from round to round.
     - Simultaneous accesses
   * - ``register_burst``
     - Two register reads on each side followed at once by scratchpad writes from both sides, then reads of each scratchpad from both sides, six times with one side skewed as in ``collisions``.
     - Register map, Simultaneous accesses
   * - ``credits``
     - Small TX credit windows with own consumption, PH and PD withheld on H, NPH withheld on H while posted writes pass, CPLH and CPLD withheld on E, small RX credit advertisements, and a slow TX ready.
     - Credits, Ordering
   * - ``read_errors``
     - Completer answers of UR and CA to reads of one and of four sub-requests, which end the original read with one completion of that status, poisoned completions forwarded with EP, and reads to a silent completer that end with one Completer Abort after a 50 us timeout on a short time base, followed by reads that reuse the tags. Both sides have a max read request size of 4 KiB. Because the model leaves open which side counts ``CPL_ERROR`` and ``CPL_TIMEOUT``, the test compares the sum over both sides: it must rise by exactly the number of UR and CA completions that matched a sub-request, and by at least one for each read that timed out.
     - Reads
   * - ``link_down_host``
     - The host link goes down in mid-traffic and comes back. Writes toward it are dropped and counted, outstanding reads end with one completion, ``LINK_STATUS``, ``LINK_EVENT`` and the link interrupt of side E, and traffic after the link returns. After the link returns, its controller gives credits back 150 cycles late and 40 writes toward it follow at once, so that the limits that both ends count afresh from flow-control initialization bind. With a controller model that kept its counts across the link drop, both tests fail on a credit overrun.
     - Link events
   * - ``link_down_enclave``
     - The same for the enclave link.
     - Link events
   * - ``reset_traffic``
     - Reset in mid-traffic three times, with register accesses offered in the first cycle after reset, and in the second and third round already while reset is low, when the controller models hold the first beat of a new TLP valid through reset and the scrub. No valid or ready output may rise while reset is low.
     - Clock and reset
   * - ``random_init``
     - Both LUT windows enabled with no segment programmed. Each side writes and reads every segment and gets a drop or a UR, and the counters show it.
     - Windows, Request handling, Clock and reset
   * - ``perf``
     - 64 back-to-back 256-byte writes from E to H. The test prints the worst and mean first-beat latency and the idle cycles on H TX, and checks them against 12 cycles and zero.
     - Forwarding
   * - ``read_end_race``
     - ``TIME_BASE`` is 8 and ``CPL_TIMEOUT`` 50, so a read's Completer Abort is due 400 to 464 cycles after its sub-request (the set value plus 2 us plus 48 cycles). Eight lone reads to a silent host time out inside that window. Then a 64-byte enclave read is ended by its completion, by host link down or by its completion timeout while a second read is issued. The completion and the link down are driven 20 cycles before to 19 cycles after the second read's sub-request leaves H TX, and 390 to 429 cycles after the first read's, in two passes of 40 rounds. A timeout is not driven, so rounds are repeated, up to 1,000, until it has fallen at each of those 40 offsets. Every index is idle for longer than the timeout before a round. Each read must get exactly one final completion, the second read never a Completer Abort except after link down, a timeout must fall inside the window (measured from the sub-request on H TX to the Completer Abort on E TX, with 16 cycles allowed either way for the path to the ports), a completion must be either forwarded or counted once as ``UNEXPECTED_CPL``, and ``CPL_TIMEOUT`` of both sides must rise by the number of reads aborted. After each kind of ending all 32 tags toward the host must be in use at once. ``CPL_TIMEOUT_LATE_US`` and ``CPL_TIMEOUT_LATE_CYCLES`` hold the 2 us and 48 cycles that the specification allows past the set value.
     - Reads, Link events
   * - ``read_perf``
     - 160 reads of 4 KiB from side E toward H, and then from H toward E, with max payload sizes of 512, a max read request size of 4096, infinite completion credits at the requester and one completion per 256-byte sub-request. The memory model times each completion so that its last beat arrives 533 cycles (1 us) after the sub-request's last beat. The test prints ``read_perf: outbound NN.NN Gb/s`` and ``read_perf: inbound NN.NN Gb/s``, the completion payload delivered to the requester in a window of 32,768 cycles that starts 4,000 cycles after the first completion, at 533 MHz. Each direction must reach 63.0 Gb/s.
     - Reads
   * - ``ordering``
     - Posted writes followed by a read of the same data and a doorbell, with a slow TX, so that the read data and the interrupt must wait for the writes.
     - Ordering
   * - ``random``
     - Random writes, reads, scratchpad accesses and doorbells from both sides with random sizes, max payload and read request sizes and RCB.
     - All of the above
   * - ``irq_credits``
     - The host advertises 32 PH credits and returns them 200 cycles late. Side E rings 320 host doorbells, each followed by posted writes toward H, and waits for each interrupt. The controller's MSI-X writes advance its own PH consumption past a wrap of the 8-bit count. Posted writes toward H must still flow afterwards, and no TLP may exceed the credit limit.
     - Credits, Interrupts
   * - ``link_down_tags``
     - With the completer's memory model holding its completions and a max read request size of 512, the requester issues eight 4 KiB reads, so that all 32 tags of the direction are in use and more sub-requests wait. Half of one read is returned, ending inside two of its sub-requests, and then the completer's link goes down. Each of the eight reads must end with exactly one Completer Abort. After the link returns, new reads must complete. This is run for the host link (outbound reads) and then for the enclave link (inbound reads).
     - Reads, Link events
   * - ``late_completion``
     - ``TIME_BASE`` is 2 and ``CPL_TIMEOUT`` 50, and the completer holds the completion of one read until the requester has its Completer Abort. The late completion is then sent while 200 normal reads of 64 to 512 bytes run with a longer timeout. It must be dropped and counted as ``UNEXPECTED_CPL``, the tag index of the timed-out read must be used again at least twice, and all read data must match. Both directions are run.
     - Reads, Request handling
   * - ``model_split_order``
     - The enclave's max payload size is 128 and its posted header credits allow one TLP. The host writes 256 bytes to direct window 0, aligned and at offset 0x40, and then reads them back. The read must not leave E TX until the credits return and the last piece has left.
     - Ordering, Forwarding
   * - ``model_link_down_ca``
     - The enclave reads 256 bytes from the host, the host holds the completion, and the host link goes down. The enclave must get exactly one Completer Abort, and a read after the link returns must complete.
     - Link events, Reads
   * - ``sealed_out``
     - One-TLP, four-TLP and randomly split records of all 16 contexts with plain writes between them, RX gaps, TX ready gaps, small host posted credit windows returned late, and host max payload sizes 128, 256 and 512. The metadata region is placed above and below 4 GiB. Sealed reads on both sides get UR. Key state, counters and ``CTX_DROP_COUNT`` are read back after each phase.
     - Sealed windows, Outbound sealing
   * - ``sealed_interleave``
     - A four-TLP record interleaved TLP by TLP with a four-TLP record of another context, and with one-TLP records of another context, at each host max payload size.
     - Outbound sealing
   * - ``sealed_drops``
     - Each row of the outbound precedence table: poison at a record start and inside a record, each rule break (offset, length, overrun, byte enables) with the open record kept, no key, equal salts, the exhaustion limit, a record abandoned by a new start, TLPs that continue no record, and a quarantined context. Each drop is followed by reads of ``FIRST_ERROR``, its header and ``SEAL_EVENT``, with every sealed event unmasked on its own vector. The quarantine comes from one inbound record with a bad tag and a threshold of one. Last, two records are sealed while the host link is down. Their counters must be taken and each of their three data and two metadata writes must count ``LINK_DOWN_DROP``, and a record after the link comes back must carry the next counter.
     - Outbound sealing, Sealed-path registers, Link events
   * - ``sealed_keys``
     - A key write refused for the active slot and for the previous slot during grace, and accepted after grace. Two key writes back to back. A key write refused for a slot whose records wait for release, with the enclave's posted credits held back until six verified inbound records have backed up into the hold buffers, and accepted once they have left. A rollover requested while a record is open, which takes effect at the record's end (epoch in the metadata). Exhaustion one below and at the limit. A counter restore that tries to lower the counter. A zeroize while a sealed TLP leaves H TX slowly with more records queued behind it, and one between the TLPs of a four-TLP record. The enclave link going down and up, with the same keys reloaded and the counters kept. A context with equal salts. The worst time from a key write to the next transfer is printed.
     - Keys, epochs and counters, Key port
   * - ``sealed_failed_piece``
     - H TX is held while a record's first 64-byte TLP, a second TLP one beat shorter or one or two beats longer than its length field, and the next one-TLP record of the same context are queued, in two rounds also with a record of another context between them. The long TLP must be dropped as ``MALFORMED``, and the next record must be sealed with the following counter and its metadata, with no ``ZEROIZE_DISCARD`` and no drop counted for the context. In two more rounds only the first TLP of the next record is queued, and its second TLP is sent after H TX resumes, so the record must stay open across the failure and be sealed whole. The context then seals a two-TLP record.
     - Outbound sealing, Request handling
   * - ``sealed_reset``
     - Reset in the middle of sealed traffic twice, with a key write and a sealed write offered in the first cycle after reset. The counters are restored above their old values before the old keys are loaded again.
     - Clock and reset, Keys, epochs and counters
   * - ``sealed_perf``
     - 2,000 one-TLP and 2,000 four-TLP records with only the outbound direction sealing, host credits infinite and ready always high. The test prints the cycles per record (target 24) and the idle cycles on H TX, then the first-beat latency (target 12) and idle cycles (target 0) of 64 back-to-back plain 256-byte writes. It fails when a target is missed.
     - Outbound sealing, Forwarding

Checks
------

Expected values come from the reference model, never from the design. The scoreboard checks:

- Posted writes leave each TX stream in the order their requests entered, with the translated address, the egress side's requester ID, tag 0, the original TC, attributes, EP bit and byte enables, and the split of the egress max payload size.
- Each forwarded read is covered exactly once by sub-requests that are no larger than the egress max read request size, end on 256-byte boundaries (or on the max read request size below 256), carry the original first and last byte enables, and use distinct tag indexes while outstanding.
- Completions of one request leave in address order with the correct byte count, lower address, completer ID, data and 64-byte boundaries, and no larger than the requester side's max payload size.
- A forwarded read, a completion or an interrupt never leaves ahead of a posted write toward the same side that entered before it. A completion or interrupt made by the bridge from a request on the other side is compared with the writes that entered at least 16 cycles before it.
- Each vector keeps a queue of open events with their source and the writes that must be done before them. An interrupt must satisfy the oldest open event, and it closes every open event whose writes are done. When one interrupt closes events that may have had their own requests, each of those sources may send one more request. Every event that must raise an interrupt has one by the end of the test.
- Every credit that the link partner used is returned by the end of a test.
- While a link is down, nothing is compared for order toward its side. When it returns, every earlier write toward it has left or was dropped, and the ordering checks apply again.
- From the second cycle of reset every ready, valid and credit-release output is 0, not unknown.

Cover points
------------

The tests are written so that each of these is reached. The test that reaches it is named in brackets. The points that can be seen at the bridge ports are also cover properties in ``dv/sva/gva_bridge_cover.sv``, which is bound in every top-level test. Each of them is listed below with the test written to reach it on both sides. The two reset points were seen to be reached in a run of ``reset_traffic`` and the nullified TLPs in the logs of ``malformed``. The others are taken from the stimulus of the named test, and ``make coverage`` reports each one that no test reached.

.. list-table:: Cover points at the bridge ports
   :header-rows: 1
   :widths: 60 40

   * - Cover point (each side)
     - Test
   * - A write and a read taken on RX through BAR 1, 2 and 4
     - ``plain_writes`` (writes), ``reads`` (reads)
   * - MWr and MRd leaving TX with 3DW and with 4DW headers
     - ``xlate_edges``, ``reads``
   * - A forwarded write leaving TX for each pair of ingress and egress max payload sizes (128, 256, 512)
     - ``mps_split``
   * - A read leaving TX at each egress max read request size from 128 to 4096
     - ``reads``
   * - A read of one byte, of one whole DW and of 4 KiB taken on RX
     - ``reads``
   * - A completion with status UR and one with status CA leaving TX
     - ``malformed`` (UR), ``read_errors`` (CA)
   * - A poisoned write leaving TX
     - ``poisoned``
   * - A nullified TLP leaving TX
     - ``malformed``, ``link_down_host``, ``link_down_enclave``
   * - An interrupt request taken
     - ``registers``
   * - The link going down
     - ``link_down_host`` (side H), ``link_down_enclave`` (side E)
   * - A header taken in the first cycle in which an RX ready is high after reset
     - ``reset_traffic``
   * - RX valid high while reset is low (both sides together)
     - ``reset_traffic``

The coverage run does not fail on them yet, because their first full run had not finished when they were added (see the README's known issues). The verdicts that end in a drop, the event counters, withheld credits and the wrap of the own PH count are not visible at the ports, and are reached only by the named tests.

- Each verdict of the verdict table for a posted and a non-posted request on each side (``malformed``, ``requester_filter``).
- Each event counter on each side that the plain path can raise (``malformed``, ``link_down_host``, ``link_down_enclave``).
- Each window type in each direction, with 3DW and 4DW translated headers (``plain_writes``, ``xlate_edges``).
- Each pair of ingress and egress max payload sizes (``mps_split``).
- Each egress max read request size with reads of 1 byte, of one DW, unaligned, across 64-byte and 256-byte boundaries, and of 4 KiB (``reads``).
- Each interrupt source with its vector, raised by an event and by a mask being cleared (``registers``, ``link_down_host``).
- Each credit type withheld (``credits``).
- The own PH consumption wrapping while the host's PH credits run out (``irq_credits``).
- Each link going down with writes and reads in flight (``link_down_host``, ``link_down_enclave``).
- Each link going down with all 32 read tags toward it in use and a read half returned (``link_down_tags``).
- A completion that arrives after its read timed out, with its tag index in use again (``late_completion``).
- Reset with TLPs in flight on every stream, and an access in the first cycle after reset (``reset_traffic``).

Readings of the specification
-----------------------------

Where the specification leaves a choice open, the model takes the reading below, and the tests avoid depending on it where they can.

- The stream has no DW valid, so a payload that differs from its length field is only detected when the number of data beats differs. The ``malformed`` cases differ by at least one beat.
- Reads of write-only registers are not compared, and neither is the event number of an empty ``FIRST_ERROR``.
- The status of a completion with UR or CA is checked. Its byte count and lower address are not compared, because the model does not follow how many bytes of the read had left before the error.
- Whether an error completion from the completer or a read answered after link down is logged in ``FIRST_ERROR`` is left open. The log is not compared until it is cleared again, and the counters affected by a link event are compared against a range.
- A read that reaches the bridge while the egress link is down is answered with one Completer Abort.
- How many ``CPL_ERROR`` and ``CPL_TIMEOUT`` events a read with several sub-requests counts is not given, so those counters are compared against a range on the requester's side and must not rise on the completer's side. The copy engine's reads of enclave memory are the exception, and their counts are allowed on both sides.
- "In the same cycle" in the simultaneous-access table refers to the bridge's internal execution, which is not seen at the ports. Each same-cycle outcome is one of the orders that the model accepts anyway (see Register order).
- How long after its TLP an event is counted or an error logged is not given. The model allows 16 cycles.
- A sealed TLP that enters within 48 cycles of a zeroize of its context (128 cycles after the enclave link goes down) may be sealed under the old key state or dropped under the new one. Both are accepted, its counters are compared against a range, and the test restores the counter above both values before the context seals again.
- A sealed TLP that a zeroize discards or nullifies may or may not count in ``ZEROIZE_DISCARD`` and ``CTX_DROP_COUNT``, so both are compared against a range.
- The grace period is taken to end between ``SEAL_GRACE`` microseconds and 1.25 times that plus 2 microseconds, which is wider than the specification's bound of ``SEAL_GRACE`` plus 1 microsecond and 17 cycles. No test writes a key in that interval. ``sealed_grace_edge`` checks the specification's bound.
- ``CTX_KEY_STATUS[5]`` reads 1 when the counter is at or above ``SEAL_LIMIT``.
- Whether a tag failure is logged in ``FIRST_ERROR`` is left open.

Register order
--------------

Register accesses of one side execute in arrival order, and the order between the sides is free. The model therefore keeps each write to a scratchpad, a doorbell status, a message status or a message register with the cycle it was taken and, once a later read of its side has completed, the cycle that proves it has taken effect. When the completion of a read of one of these registers arrives, the scoreboard accepts every value that some interleaving of the pending writes gives. That interleaving must include every write of the read's side that arrived before it and every write of the other side that had taken effect before the read arrived. It may include any other write of the other side that was taken before the read completed. A read that follows every pending write fixes the order, and later reads must agree with it.

Every unmasked doorbell ring and message requires an interrupt. The interrupt of a mask bit that is cleared is required when its status bit is set in every such order, and it is optional otherwise. A counter clear that is not yet confirmed by a read of its side allows the next event to be lost, so the counter is compared against a range. An event up to 16 cycles before a clear may also survive it. A ``FIRST_ERROR`` clear that is not yet confirmed allows the next error to be logged or lost. An unexpected completion logged up to 16 cycles before a decode error allows either of the two in the log, and a completion error up to 16 cycles before a clear may be logged after it. Masks and vector registers are not tracked this way, so a test reads them back before it relies on them.

Inbound sealed records
----------------------

The inbound record model (``gva_tb_inbound``) sits beside the sealed-path model of keys, epochs and registers, and follows every host piece that the verdict table sends to the sealed path. It keeps the hold buffers as far as you can see them from outside: which records are open, their data granules and metadata, and the time of their first piece. When a piece completes a record, the model selects the key slot by the record's epoch, decrypts the ciphertext with its own AES-256-GCM, seals the plaintext again and compares the tag. A record that passes is then checked against the context's anti-replay window, which the model keeps as the set of accepted counters and any restored mark. An accepted record becomes one expected posted write of 256 bytes toward the enclave, split at the enclave's max payload size, in the posted order of the piece that closed it. Because the expectation only exists from that moment, a release that leaves before its record is complete, or ahead of an earlier posted write, fails the in-order comparison. At the end of each test every released byte in the enclave memory model is compared with the model.

The model decides each outcome when the record closes, with the key state of that moment. A test must therefore leave the key state alone while a record is on its way through verify. While a test withholds enclave posted credits, the model follows each accepted record into the enclave TX queue of four TLPs. A record whose last TLP fits in the queue has finished its release and freed its slot hold, the next one may have started, and every later one waits in its buffer. A zeroize drops the records of its context that wait, and a record that may have started may or may not leave. Where the outcome is left open by timing, the model reports a testbench error, so a test that depends on it fails instead of passing by luck. The cases are a record of the previous epoch that reaches verify near the end of grace, a key slot that is loading, a piece that reaches a buffer near its hold timeout, a piece that needs a buffer while every buffer is open and one of them may be timing out, a sealed piece through a LUT window larger than 2^41 bytes (the record index is 32 bits wide), and a record whose verdict depends on whether a zeroized record updated the window.

.. list-table:: Inbound sealed-record tests
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it checks
     - Specification section
   * - ``sealed_in``
     - Records of all 16 contexts with data pieces in random order, metadata before, between and after the data, repeated pieces and metadata with other bytes ahead of the real ones, metadata TLPs of 2 to 16 records, and plain writes mixed in. A metadata TLP of four records that finds two free buffers keeps its first two parts and drops the other two as one ``HOLD_FULL_DROP``. The enclave's max payload size, credits and ready change between rounds. One metadata TLP closes two records while one enclave posted credit is left, and a host read behind it must wait for both releases.
     - Inbound records, Record format, Ordering
   * - ``sealed_in_forge``
     - A forged tag while the next record of the context is in flight, a forged tag followed by the authentic record with the same counter, forged data, epochs other than the current one, a zeroized context, a context with equal salts, and the same record after a key returns.
     - Inbound records, Keys, epochs and counters
   * - ``sealed_in_replay``
     - Counters exactly 64, 63 and 0 below the mark, each accepted at most once. Two records with one counter closed by one metadata TLP, 16 records closed back to back with counters out of order and one repeated, and runs of one context. After a reset the marks are restored (a lower restore is ignored), the old keys return, and the old records and the whole window below the mark are refused.
     - Inbound records, Rules of the sealed path
   * - ``sealed_in_rollover``
     - Rollover with records of both epochs in flight, a key write refused during grace, a record of the previous epoch failing after grace, and a key write to the previous slot after grace while a verified record waits behind five released records of another context that fill the enclave TX queue. The write is refused with reason 3, ``KEY_REFUSAL`` reads 0x8005_0003, ``CTX_HOLDS`` reads 1, ``SEAL_EVENT[0]`` is set and the sealed-path interrupt is requested. When credits return the record is released with its original key, ``CTX_HOLDS`` reads 0 and the same key write is taken. Outbound records of the same contexts run during a second rollover, and the test fails when the outbound stage does not seal.
     - Keys, epochs and counters, Key port
   * - ``sealed_in_rewrite``
     - A data piece rewritten after its record closed opens a new buffer, the released plaintext is the authenticated one, and the new buffer is freed by the hold timeout. A record written twice is a replay, and another authentic record at the same index is released after the first.
     - Inbound records
   * - ``sealed_in_full``
     - With enclave posted credits withheld, closed records are sent one at a time until a host piece stays on H RX, which must happen within 64 records. A plain write behind it must stay there too, and nothing is dropped. The test prints how many records were taken before the stall. Then 16 open records hold every buffer, and the next record's piece is dropped as ``HOLD_FULL_DROP``.
     - Inbound records
   * - ``sealed_in_events``
     - Hold timeout at 20 cycles per microsecond, a new record at the same index that must not see the old granules, quarantine after three tag failures with its interrupt and release, a poisoned piece, each rule of data and metadata pieces with its first-error log, a zeroize that lets a record already in the enclave TX queue leave and drops an open record and one in verify (``ZEROIZE_DISCARD`` rises by 2), a zeroize of a verified record that waits behind five records filling the TX queue and must never reach E TX, enclave link down with records open, waiting for release and in verify, host link down with open buffers, and a reset in mid-traffic with a sealed piece offered in the first cycle after it.
     - Inbound records, Sealed-path registers, Link events, Clock and reset
   * - ``sealed_in_index_pairs``
     - Two segments of side H sealed for one context, two segments apart. Two open records whose indexes differ by 16, 64 or 256 have their 64-byte data pieces interleaved, in rising or falling order, and both metadata pieces follow in either order. Each pair is sent authentic, with the lower record's tag forged and with the higher one's forged, and four records at ``a``, ``a + 16``, ``a + 64`` and ``a + 256`` follow with one forged. The authentic records must leave E TX within 3,000 cycles of the last piece with their own plaintext at their own enclave addresses, only the forged record is dropped, and ``TAG_FAIL``, ``HOLD_TIMEOUT``, ``HOLD_STATUS``, ``CTX_TAG_FAIL_COUNT``, ``CTX_QUARANTINE_FAILS`` and the mark are read after each group.
     - Inbound records, Record format
   * - ``sealed_grace_edge``
     - ``TIME_BASE`` is 64. After a rollover with ``SEAL_GRACE`` of 12 and of 40 us, a record of the previous epoch that closes 340 cycles before grace ends must be released, one that closes 80 cycles after the latest end must fail as a tag failure, and ``CTX_KEY_STATUS[4]`` must read 1 and then 0. Here the model takes grace to end no earlier than ``SEAL_GRACE`` microseconds and at most ``GRACE_LATE_US`` (one) microsecond and ``GRACE_LATE_CYCLES`` (17) cycles later, as the specification states. Then the context is zeroized with the transfer from 9 cycles before to 10 cycles after the nominal end of a 12 us grace, 20 rounds, each after a fresh rollover whose grace must still run 200 cycles before its end. After the zeroize both slots and the grace bit must read 0, an open record is dropped as ``ZEROIZE_DISCARD``, a record of the previous epoch fails, and key writes to the previous and the active slot are taken. In 20 more rounds a second rollover is written from 11 cycles before to 8 cycles after the end of the first grace. A record two epochs back must then fail, and the new grace must run its full length. Last, the grace bit is read every few cycles around the end of grace periods of 12, 40 and 100 us. A read answered before ``SEAL_GRACE`` has passed must find grace running, and a read taken more than ``GRACE_LATE_US``, ``GRACE_LATE_CYCLES`` and 16 cycles after it must find grace ended. The time at which the bit clears is printed.
     - Keys, epochs and counters, Inbound records
   * - ``sealed_in_perf``
     - 2,000 records with data pieces of 256 bytes and one metadata TLP per 8 records, with infinite credits. The test prints the cycles per record from the first piece on H RX to the last release on E TX, and checks at most 24 with only the inbound direction sealing and at most 40 per direction with 2,000 outbound records at the same time. The second part fails when the outbound stage does not seal.
     - Inbound records

Every inbound test first checks the GCM model against the record vectors and runs the inbound model alone on a few records, and ends by reading the side H counters, ``HOLD_STATUS``, ``QUARANTINE_STATUS``, ``KEY_STATUS`` and the per-context counts, marks and hold counts of every context.

Where the specification leaves a choice open, the inbound tests take these readings:

- A hold buffer is freed by the hold timeout between the set time and 1.5 times it plus 2 us, and grace ends between half the set time and 1.5 times it plus 2 us.
- Whether an inbound piece dropped for quarantine sets ``SEAL_EVENT[3]`` is left open.
- A record that zeroize or enclave link down drops while enclave credits are withheld counts as ``ZEROIZE_DISCARD``, and after enclave link down the count may appear as ``ZEROIZE_DISCARD`` or ``LINK_DOWN_DROP``.
- Tag failures, replays and hold timeouts may or may not be logged in ``FIRST_ERROR``. Dropped pieces are logged.
- A metadata piece of a segment that is not sealed has no context, so no per-context drop count is compared for it.
- A record's release starts no earlier than 23 cycles after it closes, the time to hash its 18 blocks, take the result and run the anti-replay check. A zeroize whose transfer comes sooner finds the record in verify.
- ``sealed_in_full`` looks for the stall record by record, because the records that wait in the enclave TX queue free their buffers.

A test learns whether the outbound stage seals by sending one outbound record of context 15 past the model. When no ciphertext and metadata write leave H TX, the parts that need both directions sealing fail.

A record that one part of a metadata piece closes can be released before the piece's last beat. The inbound tests therefore hand every metadata piece of more than one record to the model at its first beat, and the model ignores the piece when its last beat is taken.

Sealed reads
------------

The sealed-read model takes each enclave read of a valid, read-enabled sealed segment when its last beat is taken. It lists the records that the read touches, their metadata group reads (eight records, or four at a host max read request size of 128) and their data reads (one of 256 bytes, or two halves of 128). It then opens each record from the host memory image with its own AES-256-GCM under the slot that the record's epoch selects and the context's send salt. A record that passes gives the expected bytes, and the first record that fails sets the point from which no byte may come back, so the read must end there with one Completer Abort. Bytes of the records before it may come back or not. The failure is counted as the Sealed-read failures table says.

Every read that the bridge sends to the host is matched with one of these expected reads by address and length. The model checks its requester ID, byte enables, tag index against every outstanding host read, that a data read follows the arrival of its metadata group, that a second half follows its first half with the same tag, and that the read does not pass a posted write toward the host. A host read of a later enclave read may leave ahead of the data reads of an earlier sealed read, but only once that read has left the NP queue. When it leaves, at most three earlier sealed reads may still be in progress if it belongs to a sealed read, and at most four if it belongs to a plain read. The data reads of new records of one sealed read must leave in record order, and a metadata read must not bring the groups in flight or waiting for their records above four over all sealed reads. A host read of a sealed read that has ended is reported. The model answers it from the host memory and can apply a planned fault: a poisoned completion, one completion with UR or CA, or no answer at all. The completions are split at the RCB, and can be kept in a pool that releases them in a random legal order or pairs two data reads line by line.

You place records with ``seal_record`` and ``place``, which write the ciphertext at the record's translated address and the metadata at its metadata address, in the host memory and in the model's image. A forged record is placed by changing its fields between the two calls. ``add_fault`` plans a fault on the next metadata or data read of a record, and ``set_order`` chooses the completion order.

.. list-table:: Sealed-read tests
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it checks
     - Specification section
   * - ``sealed_read``
     - Whole and partial records, reads across records and metadata groups, 4 KiB and 1-DW reads, at host max read request sizes of 128, 256 and 512 with enclave max payload sizes of 128 and 256 and host RCB 64 or 128, 24 random reads per pairing, a metadata region below 4 GiB behind a masked base, the first-beat latency of single reads on a quiet link (at most 32 cycles), and records sealed by the bridge and read back at once.
     - Sealed reads, Reads, Record format
   * - ``sealed_read_forge``
     - Forged data and tag, a changed counter, epochs one above and one below the current one, a record moved to another index, nonzero metadata bytes 12 to 15 (which pass), no key after a zeroize, equal salts, quarantine at a threshold of two with its release, poisoned metadata and data completions, metadata and data reads answered with UR or CA, the same at a host max read request size of 128, both epochs during grace and the previous one after it, a slot hold shown in ``CTX_HOLDS`` while a record's data is held back, metadata and data reads that time out, and reads that stay refused with UR. Each failing read sits between good records, and the good records are read again afterwards.
     - Sealed reads, Keys, epochs and counters, Sealed-path registers
   * - ``sealed_read_order``
     - Plain reads with reordered host completions, sealed and plain reads with completions split at 64 and 128 bytes in random legal order, two sealed reads whose data completions come line by line (A0, B0, A1, B1), sixteen 4 KiB sealed reads outstanding with completions held back and plain reads mixed in, and all of it at a host max read request size of 128.
     - Sealed reads, Reads
   * - ``sealed_read_link``
     - The host link goes down while every outbound tag is in use: a 4 KiB sealed read whose first eight records have returned, a sealed read whose data is held back, a sealed read whose metadata is held back and takes the last tag, and plain reads. Every read gets exactly one final completion, a Completer Abort, and nothing leaves on either TX afterwards. Sealed reads pass again once the link is back. A metadata read and a data read are then held past the completion timeout, each read ends with one Completer Abort, and their late completions are dropped and counted as ``UNEXPECTED_CPL`` on side H.
     - Sealed reads, Link events, Reads
   * - ``sealed_read_keys``
     - A key write to slot 0 after a rollover and the end of grace, while a sealed read's record holds slot 0 with its data held back, is refused with reason 3 and ``CTX_HOLDS`` nonzero, the record still passes, and the same write is taken once the read has finished. Zeroizes while a record's data is held, while its metadata is held and between two completions of a record each end the read with one Completer Abort and no data. Reads of both epochs pass during grace, and a read of the previous epoch after grace ends with a Completer Abort counted as a tag failure.
     - Keys, epochs and counters, Key port, Sealed reads
   * - ``sealed_read_mix``
     - A sealed read whose record arrives as two 128-byte completions, with an inbound record of the same or another context and three plain host writes taken between them, in later rounds with a second sealed read interleaved. Every read, release and write completes with the expected data and order.
     - Sealed reads, Inbound records, Ordering
   * - ``sealed_read_perf``
     - Cycles from a record's last completion beat on H RX to the first data beat of its plaintext on E TX, for single-record reads alone and while the enclave streams sealed records at full rate (at most 32 cycles each), and the sealed-read throughput of sixteen 4 KiB reads with a 1 us host round trip, which must reach the goal of 45 Gb/s. With ``+reads_together`` (``top_sealed_read_perf_together``) the test runs only eight rounds of four one-record reads of four contexts beside the same outbound stream. The data completions of each round are held and then sent back to back at RCB 64. The test prints the range of the latency, which has no limit under this load, and the worst latency counted from the later of the last completion beat and the end of the previous TLP on E TX. Every read is checked against the model and its placed plaintext.
     - Sealed reads
   * - ``sealed_read_pipeline``
     - Four or more sealed reads in flight at once (the test fails below four), with a plain read after each, at host max read request sizes of 512, 256 and 128 and RCB 64 and 128. Host completions of all reads are released one at a time in random order and sometimes merged across RCB units, and both TX streams have ready gaps of 10 to 75 percent.
     - Sealed reads, Reads
   * - ``sealed_read_tags``
     - Sealed reads of two and four records and plain reads are sent with their data held at the host until no read leaves H TX. The unanswered host reads must use distinct tags and, with the answered metadata reads, account for all 32, and both kinds must hold tags. Four more reads queue behind them, then every host read is answered in random order and every read completes, followed by a load. This is run at host max read request sizes of 512 and 128, where only second halves are held.
     - Sealed reads, Reads
   * - ``sealed_read_link_stages``
     - Four sealed reads of two records, each followed by a plain read, are taken to one stage before the host link goes down: metadata reads out, data reads out, every completion taken and the tag checks running (0 to 8 cycles after the last beat), or the first plaintext on E TX with E TX at 15 percent ready. Every read gets exactly one final completion, a Completer Abort up to the data stage, and nothing leaves H TX afterwards. After the link returns, eight sealed reads of 96 bytes to 4 KiB and eight plain reads must complete. The four stages run twice. ``+first_stage=N`` starts the first round at stage N.
     - Sealed reads, Link events, Reads
   * - ``sealed_read_timeout_stages``
     - The completion timeout is 500 to 625 cycles. Four sealed reads wait for their metadata, then four wait for their data, and each ends with one Completer Abort. Then one read waits for its data while a stream of sealed reads keeps three more verifying, and again with E TX at 15 percent ready so that they are sending, and only the waiting read is aborted. The late completions of every timed-out read are counted as ``UNEXPECTED_CPL`` on side H, the timeouts on both sides add up to the reads aborted, and a load follows each step.
     - Sealed reads, Reads
   * - ``sealed_read_forge_last``
     - In each of 12 rounds one record of a read of one to four records is forged in its last ciphertext byte, its tag or its counter, and three good sealed reads and plain reads are in flight beside it. The good reads complete first, the records before the forged one are answered, and the forged record's last 64-byte completion follows 60 cycles after its other three, with E TX idle. The read ends with one Completer Abort and no byte at or after the forged record. Four rounds read only 4 or 64 bytes of the forged record, so the whole request fits in the first plaintext beat.
     - Sealed reads
   * - ``sealed_read_zeroize_edge``
     - A record's last completion is released and the context is zeroized 0 to 11 cycles later, so that the transfer lands from 2 cycles before to 9 cycles after the last beat on H RX (the spread is printed). The read either passes with correct plaintext or ends with one Completer Abort. Then the enclave link goes down at 2 to 7 cycles after the release, the read gets at most one final completion, and after the link returns and the keys are reloaded a load must complete. The controller model restarts the enclave's credit counts when its link returns, as the specification states.
     - Sealed reads, Keys, epochs and counters, Link events
   * - ``sealed_read_abort_load``
     - Four sealed reads of four records in flight with completions in random order: one with a forged record, one with a poisoned data completion, one whose context is zeroized once it has a data read out, and one good, with plain reads between them. Each failing read ends with one Completer Abort, and a load of 16 sealed reads and plain reads that follows must pass. Four rounds, the last at a host max read request size of 128.
     - Sealed reads
   * - ``sealed_read_split_wait``
     - Three sealed reads hold their data at the host while a fourth read's record arrives as two completions (two host reads at a host max read request size of 128). Between them the host sends one inbound record, or 16 records closed by one metadata TLP, and three plain writes, which H RX takes before the second completion, except in every fourth round where the second completion follows at once. Every read, release and write completes with the expected data and order.
     - Sealed reads, Inbound records, Ordering
   * - ``sealed_read_inbound_perf``
     - 2,000 inbound records in groups of eight arrive at full rate while 4 KiB sealed reads run continuously, four at a time, with a 1 us host round trip and infinite credits. The test prints ``sealed_read_inbound_perf: inbound N cycles per record while 4 KiB sealed reads run`` (from the first piece on H RX to the last release on E TX) and ``sealed_read_inbound_perf: sealed-read throughput N Gb/s while inbound records arrive at full rate``, with no limit. Then fresh inbound records, each a 256-byte data TLP followed by its metadata TLP with a new counter, arrive at full rate and are released to E TX, where the scoreboard checks every write against the model. Meanwhile 32 single-record sealed reads run one at a time with 64-byte completions after 4 to 30 cycles. Each read gives two figures. The first is the cycles from the record's last completion beat on H RX to its first plaintext beat on E TX, which has no limit and is printed as ``sealed-read latency from the last completion beat``. The second runs to the same beat from the later of the last completion beat and the last E TX beat of the releases of every inbound record whose completing TLP (here its metadata) entered H RX before that beat. It must be at most 32 for every read, and the worst is printed as ``sealed-read latency with E TX free``. A read whose first plaintext beat leaves before such a release has ended fails, and so does a write on E TX that is not the next expected release. Under this load every read waits for earlier releases, so the second figure shows only how soon the completion follows the last of them. The time of the tag check while inbound records verify is spent inside that wait and is not measured here.
     - Sealed reads, Inbound records, Ordering

Every sealed-read test first runs the model alone on three records, with the testbench acting as the bridge, and ends by reading the counters of both sides, ``SEAL_EVENT``, ``QUARANTINE_STATUS``, ``KEY_STATUS`` and the counts and hold counts of every context.

Where the specification leaves a choice open, the sealed-read tests take these readings:

- The outcome is decided from the host image and the key state when the read is taken. A test leaves both alone while the read is in flight. After a zeroize of the context a read in flight may pass or end with a Completer Abort, and ``CTX_TAG_FAIL_COUNT`` and ``CTX_QUARANTINE_FAILS`` of the context are compared against a range that allows one more failure for each read that was in flight.
- Several records of one read may fail with the same case, and the read counts that case once. The abort then falls at the first of them. A test that makes two records of one read fail with different cases is reported as a testbench error, because which of them ends the read depends on timing.
- A poisoned or failed host completion counts ``POISON_DROP`` or ``CPL_ERROR`` on side E only. Whether it also counts in ``CTX_DROP_COUNT`` is left open, and so is whether a sealed-read failure is logged in ``FIRST_ERROR``.
- A poisoned metadata completion fails the first record whose metadata it carries.
- A host read that times out is counted as a plain read's timeout, so ``CPL_TIMEOUT`` is compared against a range on both sides.
- A tag index counts as in use from the host read until its last completion.
- ``CTX_HOLDS`` is compared only while no open read of the context can take or end a hold. A key write in that state is reported as a testbench error when reasons 1 and 2 do not decide it.
- The verdict table still answers sealed reads with UR in row 10. The model follows the Sealed reads section instead.
- A sealed read counts as in progress for the queue check while it has not failed and some of its host reads have not been seen on H TX. The host reads of the walker reach H TX in the order in which they are issued, so a read whose last host read has been seen has surely released its place.
- A metadata group counts toward the limit of four from its host read until every record of the group has its data read out. A group of a read that has ended or failed is left out, because the specification does not say when it is let go.
- Address order applies to the data reads of new records. A second half follows its first half and may leave after the first half of the next record.
- After a Completer Abort a host read of the read may still wait in H TX, and the specification gives no bound on that wait. A host read of an aborted read is therefore reported only when its metadata group or first half arrived after the abort left E TX. A host read of a read that passed is always reported.
- The spacing of at least 68 cycles between data reads of new records while closed inbound records wait for verify is not checked read by read, because you cannot see at the ports when a closed record waits for verify. ``sealed_read_inbound_perf`` prints the throughput of both directions instead.
- A completion that waits behind the first completion of a sealed record is not checked cycle by cycle, and neither is the rule that a request whose data has arrived never waits for another request's data, because the specification gives no bound for either. The scoreboard checks the order of completions within one request only.

The link, key, mix and perf tests follow every enclave request to its final completion on E TX themselves, and they compare the plaintext of each passing read with the records that they placed. They tell the model what the key state and the host do after a read was taken: a test that holds a host read past the completion timeout, or zeroizes a context between a record's data read and its tag check, marks that read as ending with a Completer Abort. When a metadata group's tag is freed is left open, so the link test takes every tag as in use when the unanswered host reads and the answered metadata reads together reach 32.

Counters, scratchpads and anti-replay state
-------------------------------------------

These tests hold for counters, scratchpads, messages and anti-replay state kept in flops or in register files. A counter read is compared with the model against a range: no lower than the count of every event whose TLP was taken on the read's side before the read, and no higher than the highest count between the read and its completion, because an event taken after the read may be counted before it executes. A clear of the same counter that arrives behind the read on its side executes after the read, so the count just before that clear is the upper bound of such a read, even when its completion leaves after the clear. A read of side H counters from side E may also miss events taken on side H in the 16 cycles before it.

A mark restore and the anti-replay check of a record of the same context may execute in either order. A record accepted in the 64 cycles before a restore that raises the mark to its counter or above is therefore given an open outcome: its release is optional, and ``REPLAY`` and ``CTX_REPLAY_COUNT`` are compared against a range. Later records whose verdict is the same in both orders are compared exactly.

.. list-table:: Counter and anti-replay tests
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it checks
     - Specification section
   * - ``counter_storm``
     - For 40,000 cycles both sides send short TLPs back to back that raise ``MALFORMED``, ``UNSUPPORTED_POSTED``, ``UR_SENT``, ``UNEXPECTED_CPL``, ``REGISTER_UNSUPPORTED``, ``SEALED_DROP`` and ``POISON_DROP``, and side H adds replays of one accepted record. Every 400 cycles each side reads its counters of decode events. At the end every counter of both sides, side H's counters from side E and the per-context counts are compared with the model, and again after every counter is cleared and a shorter storm runs. ``+storm_picks=MASK`` limits the kinds of TLP.
     - Register map, Request handling, Inbound records
   * - ``counter_monotonic``
     - 3,000 reads of a counter, offered as fast as the link takes them, while its events occur: side H's ``UNSUPPORTED_POSTED`` and ``UR_SENT`` read from side E, then each side's own counters read between its own events with a clear every 97 reads. No read may return less than an earlier read of the same counter, except after a clear, and every read is compared with the model. The cycles per read are printed.
     - Register map, Simultaneous accesses
   * - ``sealed_replay_edge``
     - Marks of 100, 191, 255, 4,095, 2^32 - 1, 2^32 and 2^32 + 63, each followed by counters 64, 63, 62, 1 and 0 below it, a repeat of 63, a jump of 64 and the counters that the jump leaves 63 and 64 behind. Sixteen records closed by one metadata TLP with counters that move the mark inside the burst. Then 24 mark restores to 100 above the mark, each racing the close of one record from 44 cycles before to 2 cycles after the restore, with counters above, at, and below the restored value and below the old mark. Afterwards the racing counter, and below the restored value also the restored value and one between the marks, must be refused, and the mark must read back as expected. Every record must close without a dropped piece.
     - Inbound records, Sealed-path registers, Rules of the sealed path
   * - ``register_file_reset``
     - Scratchpads, messages, counters, inbound records and a restored mark are written, and reset comes in the middle of that traffic three times. Reads of counters, scratchpads, messages, marks and counts on both sides, an event, and a scratchpad and message write with reads behind them are offered in the first cycle after reset. Every value must be its reset value or the newly written one, and an inbound record with counter 0 of each context must be accepted. It also runs with the simulator's random initial state, seeds 3 and 4 (``top_register_file_reset_init`` in the test list).
     - Clock and reset, Register map, Inbound records
Copy engine
-----------

The copy engine has no port of its own, so the model follows it from what the bridge does at its ports. A descriptor enters the model when the read that fetches it leaves E TX. The model takes its fields from the enclave memory image, and it predicts each record from the translation, segment and key state of that moment: a record that the translation refuses (``WINDOW``, ``SEGMENT``, ``ENABLE``, ``PLAIN``), a spill record that the outbound stage drops (``QUARANTINE``, ``NO_KEY``, ``EXHAUSTED``), and a fill record whose tag check fails (``ABORTED``). The first predicted failure in ring order decides the status of its descriptor and the stop that follows.

The engine's own traffic is told from the rest by address. Tests place the ring, the spill sources and the fill targets in enclave memory at addresses that no window reaches (from ``0x9_0000_0000``), and each spill record is claimed at its translated host address and its metadata address. Everything else is compared by the scoreboard as before, so an engine TLP at a wrong address shows up as an unexpected TLP.

.. list-table:: Checks of the copy engine
   :header-rows: 1
   :widths: 25 75

   * - Traffic
     - Check
   * - Descriptor fetch on E TX
     - Starts at the next index to fetch, reads 1 to 4 whole descriptors, never past the ring's end or ``COPY_PRODUCER``, never while the engine is stopped, and never with more than four descriptors surely in flight. A descriptor whose work is all seen done may already have retired, because its status write can wait behind withheld credits.
   * - Spill source read on E TX
     - Lies inside one record, with the enclave's requester ID and full byte enables, and no byte is read twice. A source read in the memory model's error window makes the record fail with ``TIMEOUT`` (silent) or ``CPL_ERROR`` (UR, CA or poison).
   * - Spill ciphertext and metadata on H TX
     - The ciphertext bytes are collected by address. When the metadata write arrives, the record is sealed again with the GCM model under its counter and epoch, with each key that the context may have used (the active slot, the other slot, the state before a zeroize). The tag and every ciphertext byte must match. Engine records of a context must take rising counters among themselves, an enclave record's counter must be above every counter of its context that had left H TX before its first piece entered, and no counter of a context may be used twice. A write whose payload equals the record's plaintext is reported at once. Ciphertext before the record's source was read, and a repeated byte, are errors.
   * - Fill reads on H TX
     - Each fill read of up to 4 KiB becomes a sealed read of the sealed-read model when its first metadata read leaves, so the host reads, tag indexes, group limits and faults are checked and answered as for enclave sealed reads.
   * - Fill writes on E TX
     - At most 256 bytes and the enclave max payload size, inside one record, with the enclave's requester ID, full byte enables and the plaintext of the record. No byte may leave before every host completion of its record's ciphertext and metadata has arrived, no byte of a failing record or a later record of the same read may leave, and no byte may be written twice.
   * - Status writes on E TX
     - One DW with first byte enable 0xF at DW6 of the next descriptor in ring order, with ``DONE`` set. The cause and records done must be the predicted ones, every record counted as done must have been seen done before, and after a failure every later status must be ``CANCELLED``. A cause that a link or key event made possible is also accepted (see below).
   * - Operation order
     - A descriptor whose operation differs from an earlier one in flight issues nothing until every spill record of the earlier ones is sealed and every fill read has all its host completions.
   * - ``COPY_CONSUMER``
     - Never ahead of the status writes seen on E TX when the completion leaves, and not behind those seen 64 cycles before the read entered.
   * - ``COPY_STATUS``
     - ``STOPPED`` only after a failure, with its cause and failing index. Once ``STOPPED`` was read it stays until an error clear.
   * - Engine counters
     - Between the events seen 64 cycles before the read entered and those seen when its completion leaves, counted from the last clear. A read never returns less than the read before it.
   * - Interrupts
     - A request of the engine's vector needs a retired descriptor with its flag, or a stop, while ``IRQ_ENABLE`` is set. Several may merge into one request. One owed at the end of a test is an error.
   * - Local stamp
     - A register read, a forwarded host read or a completion that entered after a register read or an interrupt had shown engine writes entered must leave after those writes. The values of ``COPY_RECORDS_FILLED`` and ``COPY_CONSUMER`` are themselves such evidence, since their completion may only leave after the writes they count.
   * - Bus master enable
     - No engine read leaves E TX and no fill read starts more than 200 cycles after bus master enable fell.

Every copy test first checks the model on a private copy, with the testbench playing the engine: a spill of two records, a fill of two records through the sealed-read model, their status words, an interrupt and a consumer read must pass, and a wrong ciphertext byte, a consumer index ahead of the status writes and a write of a forged fill record must each give exactly one mismatch. Run a copy test with ``+copy_check_verbose`` to see those planted mismatches, and with ``+copy_trace`` to have the model print every engine TLP it takes.

An enclave sealed write to a context that the engine also spills for goes to the same checker instead of the sealed-path model, because the order in which the outbound stage gives out counters is not seen at the ports. Its ciphertext is checked when its metadata leaves, as for an engine record.

You write a copy test with these helpers of the test class:

- ``copy_setup`` programs the windows, sealed segments, salts and keys of the sealed-read tests, then the ring with interrupts on vector 9.
- ``copy_spill`` and ``copy_fill`` write a descriptor at the next index with fresh plaintext, or with records sealed in host memory (one of them forged if you ask), and ``copy_put`` writes any descriptor, also a malformed one.
- ``copy_produce`` writes ``COPY_PRODUCER``, ``copy_wait_retired`` waits until every status up to it has left E TX, and ``copy_settle`` also handles a stop.
- ``copy_expect_stop`` polls ``COPY_STATUS`` until ``STOPPED``, reads the engine's state, clears the error and waits for ``IDLE``. ``copy_read`` returns the value of one register.

.. list-table:: Copy engine tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``copy_spill``
     - Spill descriptors of 1 to 16 records over four contexts, with host max payload sizes 128, 256 and 512 and interrupts on some descriptors.
   * - ``copy_fill``
     - Fill descriptors aligned to 4 KiB and across a 4 KiB boundary (two and three reads), at a host max read request size of 512 and 128 (halves) and an enclave max payload size of 256 and 128.
   * - ``copy_ring_wrap``
     - Ring sizes below and above the range clamped, a base bit below the ring size ignored, 70 descriptors with the producer moved by one over a ring of 32, and the producer moved by the whole ring three times.
   * - ``copy_mixed``
     - Spill and fill descriptors mixed, with enclave plain writes and reads, enclave sealed writes and reads, and host writes and reads of enclave memory at full rate beside them, RX gaps and TX and interrupt ready low 30 percent of the time.
   * - ``copy_errors``
     - Each format error (operation, reserved bits, alignment, zero length, a range that wraps), a refused window with a cancelled descriptor behind it, a plain segment, missing write and read enables, an invalid segment, a forged record in the middle of a fill with a fill behind it, quarantine, a missing key, an exhausted counter, a source completion timeout, a poisoned and an unsupported-request source completion, and a producer beyond the ring. Each stop is checked and cleared, and a good ring runs after the groups of cases.
   * - ``copy_links``
     - Host link down with spill and fill descriptors in flight, enclave link down with fill descriptors in flight (the keys are loaded again, and the cancelled descriptors run again after the clear), a zeroize of a spill context in flight, a rollover of a spill and a fill context with records of both epochs in flight, and bus master enable cleared for 3,000 cycles in the middle of a ring.
   * - ``copy_reset``
     - Reset in the middle of a ring of spill and fill descriptors, with a ``COPY_STATUS`` read, a producer write and two more reads offered in the first cycle after reset, then every register at its reset value and a fresh ring.
   * - ``copy_spill_mps128``
     - Spill at an enclave max payload size of 128, so that every 256-byte source read returns in completions split at the 64-byte RCB, with enclave and host plain writes between them (design review V1).
   * - ``copy_spill_interleave``
     - A four-TLP enclave record of a context sent one 64-byte TLP every 40 cycles while a spill descriptor of the same context runs, eight times. The test counts the pieces that had an engine record sealed before them, and fails when there is none (design review V2).
   * - ``copy_host_down_meta``
     - Host posted credits withheld while two spill descriptors run, then host link down, twice. The records waiting in tx_order(H) must fail with ``LINK_DOWN`` (design review V3).
   * - ``copy_caps``
     - Four host reads of enclave memory while spill source reads with a 2,000-cycle completion delay hold the tags, each within 4,600 cycles, and three enclave sealed reads while eight fill reads with a 2,000-cycle host delay hold the walker, each within 10,000 cycles (design review V4).
   * - ``copy_local_stamp``
     - Enclave posted credits withheld for 1,000 cycles while fill and spill descriptors run, with a register read (``COPY_RECORDS_FILLED``, ``COPY_CONSUMER``, ``COPY_STATUS``, a scratchpad) and a host read of enclave memory offered in every cycle, three times (design review V5).
   * - ``copy_perf``
     - 2,000 spill records and then 2,000 fill records in 4 KiB descriptors, each alone, with a 1 us round trip on both links and infinite credits. The test prints the cycles per spill record (goal 24, from the first to the last metadata write) and the fill throughput (goal 45 Gb/s, from the first to the last fill write), and fails when a goal is missed.

Where the specification of the engine leaves a choice open, the model accepts each allowed outcome:

- A descriptor fetched but not started when an error stops the engine may get a ``CANCELLED`` status, or none and be fetched again after the clear.
- Records of a failing descriptor after the failing record, and records of later descriptors of the same operation, may be sealed or written. They must still be correct.
- After a host link down, each descriptor in flight may end well or with ``LINK_DOWN``, ``ABORTED`` or ``NO_KEY``, with any number of records done that were seen done. After a zeroize of a context, its descriptors may end with ``NO_KEY`` or ``ABORTED``. After an enclave link down the engine stops with ``LINK_DOWN`` at the oldest descriptor in flight, or stays idle when none was in flight.
- Whether a fill record's tag failure counts in the context's tag failure and quarantine counts is taken to be as for an enclave sealed read.
- ``COPY_RING_BASE_LO`` bits below the ring size may read as written or as zero.
- The model takes each fill read to be as long as the specification allows (up to 4 KiB, to the next 4 KiB boundary of the window offset). A design that splits fill reads more finely is reported as host reads that match no sealed read.
- The ``copy_caps`` bounds are twice the completion delay plus the time to fill the tags or the walker. A design that serves the engine first when a tag frees misses them by about one more delay.

Nine of the thirteen copy tests pass: ``copy_spill``, ``copy_fill``, ``copy_ring_wrap``, ``copy_errors``, ``copy_reset``, ``copy_spill_interleave``, ``copy_spill_mps128``, ``copy_caps`` and ``copy_local_stamp``. The other four fail and carry the ``known`` option in the test list:

- ``copy_mixed``: flags remain where the model dates a fill read from its first host read, while the walker took it earlier with no enclave sealed read waiting, and counts the enclave sealed reads that arrived in between as earlier. The model should date a fill read from its walker entry, which it cannot see at the ports.
- ``copy_host_down_meta``: after the host link goes down and comes back, spill records of a cancelled descriptor take counters but their data writes never reach H TX, and a metadata write leaves without its data write. This is a fault of the design.
- ``copy_links``: the sealed-read model leaves outcomes open after an enclave link down cuts off a fill read, and it never closes its view of that read's key slot holds.
- ``copy_perf``: spill takes 35.19 cycles per record against the goal of 24, and fill gives 31.64 Gb/s against 45.

``copy_mixed`` and ``copy_spill_mps128`` pause their side traffic while they wait for the ports to go idle after each round, so that the wait checks that everything in flight completes.

The cover points below are in ``dv/sva/gva_bridge_cover.sv`` with the other port-level points. They decode BAR0 requests of side E with a 3DW header and the completions of ``COPY_STATUS`` reads.

.. list-table:: Copy engine cover points
   :header-rows: 1
   :widths: 60 40

   * - Cover point (side E)
     - Test
   * - A ``COPY_PRODUCER`` write taken on RX
     - every copy test
   * - A ``COPY_ERROR_CLEAR`` write taken on RX
     - ``copy_errors``
   * - A ``COPY_STATUS`` read returning each state, ``IDLE``, ``RUNNING``, ``STOPPING`` and ``STOPPED``
     - ``copy_errors`` (``STOPPING`` in ``copy_host_down_meta`` and ``copy_links``)
   * - A ``COPY_STATUS`` read returning ``STOPPED`` with each cause from ``FORMAT`` to ``MALFORMED`` except ``CANCELLED``
     - ``copy_errors``, ``copy_links`` (``LINK_DOWN``)
   * - An interrupt of the engine's vector taken while ``IRQ_ENABLE`` is set
     - ``copy_spill``

No test reaches the ``MALFORMED`` stop, because no descriptor can make the engine send a write larger than a record, and ``STOPPING`` is reached only when a poll falls in the drain.

Rollover boundary, metadata fate and sealed-read counts
-------------------------------------------------------

These tests drive the three cases below at the product sizes. Each one fails with a message that names the rule of the specification that was broken.

.. list-table:: Rollover, fate and count tests
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it checks
     - Specification section
   * - ``sealed_rollover_boundary``
     - Slot 1 of a context is loaded, a record is opened with a 64-byte TLP, and a rollover is requested and read back as pending with the record open. The TLP that completes the record, a poisoned TLP that abandons it, or the start of the next record is then queued with the next record right behind it, so that E RX takes them back to back. One round sends a TLP that continues nothing first, one uses four-TLP records, one interleaves three contexts, and one requests the rollover with no record open. The new record must be sealed with slot 1 under epoch 1, and ``CTX_EPOCH`` and ``CTX_KEY_STATUS`` are read afterwards. A metadata write with another epoch than the model's is reported with the rule.
     - Keys, epochs and counters, Outbound sealing
   * - ``sealed_meta_link_flap``
     - Records of two contexts, each 256 bytes in one or two TLPs, stream on E RX interleaved TLP by TLP, with 0 to 10 idle cycles between TLPs. The host link goes down 40 times, for 20 to 120 cycles each, with 150 to 500 cycles up in between. The record fate checker follows every record, the counters of side E and ``CTX_DROP_COUNT`` of both contexts are read at the end, and the run prints how many TLPs were taken while the link was down, how many records were sealed with their metadata and how many completed records were flushed. Both of the first two counts must be nonzero.
     - Outbound sealing, Link events
   * - ``sealed_read_fail_count``
     - Sealed reads of two records (four in one case) with a record in four poisoned 64-byte completions, a poisoned data completion on one and on each of two records, poisoned metadata of two groups, UR and CA on one and two data reads, UR on four data reads, CA on the metadata of two groups, one and two forged records, and one and two data reads and two metadata reads that are never answered on a short time base. Before each case the counters of both sides and the context's counts are cleared, and every counter of both sides and the context's counts are read before and after it. The rise of ``POISON_DROP``, ``CPL_ERROR``, ``TAG_FAIL`` and ``SEALED_DROP`` on side E must equal the model's count of reads ended by that case, and ``CPL_TIMEOUT`` over both sides likewise. A planned fault that meets no host read fails the case.
     - Sealed reads

The record fate checker takes a metadata write on H TX as correct only when the data TLP that completed its record (the one that ends at byte 256) left H TX before it. After that TLP has left, the metadata write must follow within 256 cycles unless the host link goes down first, and a record whose every TLP was taken with the link up and at least 128 cycles away from a change of the link must reach H TX whole. A TLP taken while the link has been down for at least 128 cycles must count once in ``LINK_DOWN_DROP`` of side E and in ``CTX_DROP_COUNT`` of its context. Within 128 cycles of a change a TLP may be forwarded or dropped, and a record may be broken in two so that its later TLPs continue nothing, so those counts and ``SEALED_DROP`` are compared against a range. Once a metadata write gives the counter and epoch, the checker seals the record's plaintext under both slots of the context, and the tag must match under one of them, with every ciphertext byte seen on H TX. Counters of a context must rise and never repeat. A test makes the checker (``env.fate = new(env.model)``) and marks the contexts that it takes with ``env.fate.watched``. Other tests make none, so their random stream is the same as without it.

The 128-cycle margin is the testbench's own figure, because Link events gives none for a TLP near a change of the link. Cases of ``sealed_read_fail_count`` in which two records of one read fail with different cases are not run, because the model cannot tell which of them ends the read. A quarantined context is not among the cases, because it is not driven from the host side.

Sealed-read ends, timeouts under back-pressure and the formal sizes
------------------------------------------------------------------

These tests check rules at the ports that are reached only at a precise timing or at the formal sizes.

.. list-table:: Sealed-read end, timeout, cipher and formal-size tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``sealed_read_middle_fail``
     - 64 random rounds of an enclave 4 KiB sealed read whose record ``k`` (0 to 15) has a changed tag byte, alone, with a 4 KiB sealed read of the next page beside it, and with plain reads that take the free host tags, at host max read request sizes 128, 256 and 512, random host completion delays and order, and host and enclave ready from 60 and 10 percent. Then two directed sweeps with the host completions held: the second half of record ``k`` is released and the first half of record ``k + 1`` follows 0 to 23 cycles later (host max read request 128), and a read of records 7 to 15 fails on record 7 while the metadata group of records 8 to 15 follows its data after the same delays (512), each at eight settings of enclave and host ready. Quarantine is off. The model's end check is on. A host read of an aborted sealed read is a mismatch when it was surely issued after the end: its tag index was last freed by the final completion of a sealed host read, taken on H RX after the Completer Abort left E TX, or it leaves after H TX has settled since then. H TX settles after 16 cycles in a row, all after the Completer Abort, of H TX ready, nothing offered, an NPH credit by each limit of the last three cycles and no posted write toward the host waiting. The test assumes that in 16 such cycles the bridge offers any host read it had queued toward H TX, and it sends no posted write toward the host. At the end a self-check on a private model must accept a host read that may have been queued before the end, and flag one on a tag freed after the end and one after H TX has settled, and H TX must have settled after at least one ended read. The bound checkers, among them the verifier's line-hold assertion, run throughout. The test runs on seeds 1 to 3.
   * - ``read_timeout_tx_stall``
     - ``TIME_BASE`` 10 and ``CPL_TIMEOUT`` 85 (850 cycles). A 4-DW read through direct window 0 in each direction while the egress TX ready, or its non-posted header credits, are held back for 279 cycles. A silent completer must see one Completer Abort more than 850 cycles and at most 850 + 2 us + 48 cycles after the sub-request's header left the egress TX. A completer that answers 810 cycles after that header must have its data forwarded with no ``UNEXPECTED_CPL``. Both cases also run with a 256-byte read. Last, at a host max read request size of 128, the second half of a sealed record waits in H TX for 279 cycles and the host never answers it, and its Completer Abort must come within the same bounds after the second half left H TX.
   * - ``sealed_read_timeout_held``
     - ``TIME_BASE`` 10 and ``CPL_TIMEOUT`` 86 (860 cycles), then 85. A one-record sealed read whose metadata read the host answers and whose data read it never answers. That data read leaves H TX in cycle T. From T + 760 to T + 1328, H TX is held by low ready, by withheld non-posted header credits, or by withheld posted header credits with four 4-DW enclave writes through direct window 0 queued ahead, and meanwhile E RX takes a 4-DW read through direct window 0 or a one-record sealed read of the next record. The Completer Abort must be the first read's only completion and must leave E TX more than the set value and at most the set value + 2 us + 48 cycles after T. The later read must have been held in H TX past that bound and must return its data after the release, and ``CPL_TIMEOUT`` must rise by one over both sides. The model checks every TLP. The test runs on seeds 1 and 2.
   * - ``sealed_cipher_mix``
     - For 6,000 cycles, outbound records of one to four TLPs on four contexts, inbound records of two contexts and enclave sealed reads of up to eight stable records of four more contexts, all at once, with RX gaps and TX ready low 10 percent of the time. Every TLP is checked by the model and the AES checker's request-hold assertions run throughout.
   * - ``formal_sizes_registers``
     - At the formal sizes, every register of the key and seal blocks of contexts 2 to 15 must read zero, ignore a write of all ones and read zero again, each read answered within 2,000 cycles, with ``ID`` read after each context. The send salts of contexts 0 and 1 must keep their values.
   * - ``formal_sizes_meta_segment``
     - At the formal sizes, a 4 MiB LUT window on side H with segment 16 sealed for context 0. Records of segment 16 (record index ``i``) with their metadata at aperture offset ``32 i``, the metadata after and before the data, first with segment 0 also sealed for context 0 and then with segment 0 plain. Each record must be released to E TX at its translated address with the plaintext of the vector, both hold buffers must be free afterwards, and ``SEALED_DROP`` of side H and the tag failures of context 0 must stay at zero.

   * - ``formal_sizes_sealed_read_middle_fail``
     - At the formal sizes, a 4 KiB enclave sealed read of 64 records of a page whose record ``k`` (0 to 63) has a changed tag byte, alone and with a 4 KiB read of the next page beside it, with random host completion delays and host and enclave ready from 50 and 30 percent. Quarantine is off. The failing read must end with one Completer Abort after at most the bytes of the records before ``k``, the read beside it must return all its plaintext, and no host read of the failing read's records or metadata may be surely issued after its end. Such a read is one whose tag index had its previous final completion start toward H RX after the Completer Abort left E TX, or one that leaves after 16 cycles in a row of H TX ready with nothing offered that began after the Completer Abort, which with infinite credits and no posted traffic toward the host is assumed to empty the bridge's H TX queue. Each comparison keeps one cycle of margin for the monitors' cycle stamps. H TX must settle so in at least one round. It runs on seeds 1 to 3.
   * - ``formal_sizes_sealed_read_timeout_held``
     - At the formal sizes, the twelve rounds of ``sealed_read_timeout_held`` with sealed reads of one 64-byte record of segment 8, under the same bounds. To withhold credits, the test forces the credit inputs, which are otherwise infinite, to a limit at the count of that type that H TX has sent. The later read's data is compared with the host words or with the plaintext of its record. It runs on seeds 1 and 2.

The tests without the ``formal_sizes`` prefix run in ``tb_gva_bridge``. The formal-size tests run in ``tb_gva_bridge_formal_sizes``, which builds ``gva_bridge`` with 2 contexts, 4 tags, 2 hold buffers and 64-byte records and drives both sides with beat drivers of its own, a host memory that answers reads with completions split at 64 bytes, and infinite credits. It has no reference model, so its expected values are written in the test from the specification, and its records come from ``dv/tests/cases/gcm_small_records.hex``, which ``dv/scripts/gen_gcm_small_records.py`` seals with the cryptography package's ``AESGCM``. For 64-byte records the test takes the record index as the offset divided by 64 and the length block as 512 bits, and its own GCM must agree with the file before any record is sent. ``make vectors`` regenerates the file and compares it with the stored one.

A sealed read can end while a host read that the bridge issued before the end still waits in H TX, for example behind a low host ready, and that read can leave after the Completer Abort. The cycle of issue cannot be seen at the ports, so the end checks above flag only a host read that cannot have been queued before the end: one whose tag was free again only after the end, or one still to come after H TX has taken everything that the bridge had queued. A design that keeps issuing host reads of an ended read is caught as soon as such a read waits for a tag or follows a settled H TX. Only ``sealed_read_middle_fail`` turns the model's end check on.

TX credits and TLPs held over a link down
----------------------------------------

These tests run the controllers as compliant link partners: each credit comes back some cycles after the TLP that took it, and a controller commits a TLP of its own only when its credits cover it after every TLP it has taken from the bridge and the sop beat that TX shows in that cycle. The TX sink then checks every bridge TLP against the limit and ``own_consumed`` that the bridge sampled in the cycle before its sop beat was first offered, and charges a TLP to the link on which its sop beat was taken. Tests with controllers that commit own writes without looking at their credits (``own_write_pct``, ``irq_own_credit``) keep a check against own counts 16 cycles old, because such a controller can overrun the link by itself.

.. list-table:: Credit and held-TLP tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``own_credit_race``
     - Product and formal sizes, four seeds. Limits after reset of PH 2, NPH 1 to 3, CPLH 2 to 5 and small data limits on both sides, credits returned 8 to 48 cycles after the TLP that took them, reads and writes in both directions through the direct windows with TX ready gaps, and both controllers committing own writes, reads and completions. No TLP may exceed a limit, every kind of own TLP must occur, and some bridge TLPs must be first offered within 16 cycles of an own rise of their type.
   * - ``read_credit_pass``
     - Product and formal sizes, both directions, three seeds. NPH limit 2 after reset, every other type infinite, and each credit returned 3,000 cycles after the TLP that took it. With TX ready low, a one-DW read toward the waiting side is offered and a second waits behind it. Its controller then commits a read of its own beside the shown header, which takes the last NPH credit, and the waiting side sends a read toward the other side in the same cycle. TX ready rises 2 to 4 cycles later. The completion of that read (answered 40 to 60 cycles after it leaves), a 64-byte posted write sent 150 cycles after the rise, and in some rounds a UR completion of a read of BAR 3 and a register-read completion must each be offered within 48 cycles of their last beat on RX, and the second read within 48 cycles of the NPH limit rise that covers it. Every TLP is checked against the limits and by the model or the test's own completers.
   * - ``probe_engine_held_read``
     - Product sizes, two rows: a host read and a descriptor fetch, or the fetch alone, wait 20,000 cycles at E TX for withheld NPH credits while the copy engine fills two fetched descriptors of 16 records each at an enclave max payload of 128 bytes and the host sends 32 posted writes toward the enclave. All 64 fill writes, both status writes and the host writes must leave E TX during the hold, and every read and descriptor completes once the credit returns.
   * - ``probe_pnum_wrap_read``, ``probe_pnum_wrap_cpl``
     - Product and formal sizes, toward each side. A read held by withheld NPH credits, or a completion held by withheld CPLH credits, while 2,100 posted writes of its flow pass it. Once the credit returns and the traffic stops, it must leave within 1,000 cycles and complete. Listed as a known issue: the held request is not sent.
   * - ``held_read_link_flap``
     - Product and formal sizes, both directions. NPH limit 2 and credits returned 600 cycles late. A read header is held on TX by a low ready while its completer's link falls and comes back up. It must get one Completer Abort. When TX takes the header 2 to 4 cycles after the rise, it counts against the new link's credits, so at most one more read may leave before a credit returns, and its index may not be given to another read. A late completion for it is discarded without ``UNEXPECTED_CPL``, and a timeout of it gives no second completion. A header that TX takes while ``link_up`` is low counts nowhere, and its index is free again.
   * - ``held_completion_link_flap``
     - Product and formal sizes. A UR completion (a read of BAR 3) held on the requester's own TX over a flap of its link, with a CPLH limit of 1. Taken after the rise, it counts against the new link, so no further completion may leave before a credit returns. Taken while ``link_up`` is low, it counts nowhere.
   * - ``tx_two_falls``
     - Product and formal sizes, three seeds, 42 rounds each on H TX and then E TX. A 64-byte posted write, a 64-byte read completion or a two-beat register-read completion is held on TX by a low ready while the link falls 3 cycles after its header is first offered, comes back up after 200 to 300 cycles and falls again 20 to 60 cycles later, twice or three times. TX ready rises from 3 cycles before to 3 cycles after the last fall. The beats that TX takes must frame whole TLPs: no beat outside a TLP, no sop inside one, none left open, exactly one nullified TLP that carries the held header, and the TLP of the same kind sent after the link returns leaves whole. The TX sinks of both testbenches check this framing in every test.
   * - ``link_down_queued_reads``
     - Bursts of reads toward a side whose link is down, with the link brought back in the middle of a burst. Every read gets exactly one final completion, a Completer Abort or its data, and a read that enters while the link is down or within 2 cycles of its rise may end either way.

Planned tests of the sealed path
--------------------------------

These cases have no test of their own yet. They are listed here so that the cases are not lost. The counterexamples of the Murphi models (see the model checking notes, section Counterexamples) join this list as directed tests. The two that need only the plain path already run as ``model_split_order`` and ``model_link_down_ca``.

.. list-table:: Planned sealed-path tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Case
   * - ``sealed_forge_inflight``
     - A forged tag while the next record of the same context is in flight.
   * - ``sealed_rollover``
     - Rollover with records in flight under both epochs, and a record of the previous epoch that reaches verify after grace (tag failure).
   * - ``sealed_rewrite``
     - The host rewrites a data piece after the record closed (design review R1).
   * - ``sealed_counter_persist``
     - Seal, enclave link down, reload, seal again; counters strictly increase (design review R2).
   * - ``sealed_zeroize_midway``
     - Zeroize in the middle of an outbound TLP, an inbound record and a sealed read (design review R3).
   * - ``sealed_hold_stall``
     - Enclave credits withheld until every hold buffer is closed; the next authentic record waits, it is not dropped (design review R5).
   * - ``sealed_read_interleave``
     - Completions of two sealed reads interleaved A0, B0, A1, B1; both verify.
   * - ``sealed_read_latency``
     - First plaintext beat within 32 cycles of the last completion beat, alone and with both directions sealing (design review R9).
   * - ``sealed_read_stream``
     - Sealed-read throughput with a 1 us round trip and metadata fetched in groups (design review R10).
   * - ``sealed_throughput``
     - 2,000 records at most 40 cycles each with both directions sealing, and 24 with one (design review R12).
   * - ``sealed_read_mrrs128``
     - Sealed reads with a host max read request size of 128 bytes (design review R14).
   * - ``sealed_salts``
     - Send and receive salts of a context differ, and a record sealed by the bridge is refused when returned at the same index.
   * - ``sealed_key_refuse``
     - A key write to a slot with a record still waiting for release is refused and reported, even after grace.
   * - ``sealed_replay_restore``
     - After a bridge reset with the replay mark restored, a replayed record is dropped.
   * - ``sealed_link_down_reads``
     - Host link down with all 32 tags out and a 4 KiB read half returned, with sealed reads among them.
