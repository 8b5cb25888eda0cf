gva_tx_order
============

The TX orderer of a side merges posted writes, forwarded reads, completions and interrupt requests onto the controller's TX stream and interrupt port. It keeps posted writes in number order, holds every read, completion and interrupt until the posted numbers below its stamp are done, gates each TLP on flow-control credits and builds the header. One instance serves each side. ``SIDE_IS_HOST`` selects the copy-engine hooks of the side: side E builds the engine's posted input and its local stamp, and side H builds the reports of engine metadata writes. Neither side builds the other's hooks.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gva_tx_order``
     - arbitration, credit counters, issue stage, output register, retire tracking, interrupt register, link-down handling
   * - ``gva_tx_order_posted``
     - descriptor queue (4 entries), payload ring (64 beats of 128 bits in two ``fakeregfile_64x64`` macros), split of writes above the max payload size, merge of engine writes and the local stamp (side E), metadata report FIFO (side H)
   * - ``gva_tx_order_np``
     - request queue (16 entries in three ``fakeregfile_32x46`` columns, each with its posted stamp) with a head register
   * - ``gva_tx_order_pkg``
     - internal types, credit check and header formatting

Every beat is issued into a one-cycle stage, where the header is formatted or the payload RAM is read, and then moves to the output register. While the output register is full and not taken, the stage holds its beat, and a held payload beat is kept on the RAM output, which holds its data between reads. A beat is issued only when the stage is empty or its beat moves on in this cycle. A posted or completion header whose credits no longer fit when it moves in waits in the output register without being offered (see Credits), and the stage holds its beat meanwhile. A read header that no longer fits is not loaded and goes back to its queue. A pending abort beat after a link drop takes the output register ahead of the stage, which waits behind it. The next beat is picked from the queues and credits alone, and the stage's room, which follows the TX ready, enters only at the last gate of each grant and of the read enable. The retire FIFO of posted numbers has two entries, one per beat that can be on its way out.

Synthesized alone as the side E build (``make synth``, line ``gva_tx_order``), the unit has 4,472 cells and 1,132 flip-flops and meets 1,876 ps with 10 ps to spare. Its largest register groups are:

.. list-table:: Largest register groups of the side E build synthesized alone, in flip-flops
   :header-rows: 1

   * - Group
     - Flip-flops
   * - posted descriptor queue (``gen_entry[0..3].entry_hold_q``, 4 entries of 112 bits)
     - 448
   * - issue stage (``stage_q``)
     - 134
   * - output data register (``out_data_q``)
     - 128
   * - credit port register (``credit_q``)
     - 101
   * - consumed counts (``consumed_*_q``)
     - 48
   * - retire FIFO (``u_retire_fifo``)
     - 24
   * - source wait counters and their seen flags (``gen_source[0..4].wait_q``, ``seen_q``)
     - 20
   * - entered and done counts of engine writes (``entered_q``, ``done_q``)
     - 6

Posted path
-----------

A write whose payload fits the egress max payload size passes in cut-through mode. Its header can be issued in the cycle after its descriptor is taken, and each payload beat in the cycle after it is written. The first TX beat is valid three cycles after the sop transfer, and back-to-back 256-byte writes leave with no idle beat. A write above the max payload size waits for its eop beat and leaves as pieces that end on multiples of the max payload size. Each piece is credit-checked alone, and only the last piece carries the number's last flag. Byte enables follow the interface specification, and a one-DW last piece takes the original last BE as its first BE.

Markers, writes that arrive with ``nullify`` before their header was issued, and TLPs that arrive as a single beat are retired without sending anything. A write that has started and then ends with ``nullify`` leaves with ``txo_ctl_nullify``, and its credits are returned to the counters because the controller discards it.

``txo_pnum_done`` is the oldest number whose last-flagged write is still between the issue stage and the TX stream, or the issued count when there is none. Reads and completions are admitted against the issued count, which is safe because every beat leaves in issue order. Interrupts are admitted against ``txo_pnum_done``, because they use a separate port.

Arbitration
-----------

When no TLP is in progress, the next TLP is chosen among three classes in round robin: posted, completion and read. Within the completion class the read-path stream, the UR completions and the register-read completions also rotate. A class takes part only when its head has credits and, for reads and completions, its stamp is reached. A granted read stays at the head of its queue until it is offered, and the read class does not take part meanwhile. Posted writes therefore get every slot when they are alone, and a completion or posted write is never held behind a read, also not behind one that waits for an NPH credit. Once a TLP is chosen its beats follow back to back.

Read reports
------------

The read tracker starts the completion timeout of a sub-request when its header leaves TX, so the unit reports each read it sends. A flag follows the read header through the issue stage and the output register. When the controller takes that beat while the port's ``link_up`` is high, ``txo_npt_sent_valid`` pulses in the next cycle with the header's tag (bits 15:8 of DW1) on ``txo_npt_sent_tag``. The port's ``link_up`` is used as it arrives, so a header that waited on TX over a link down and is taken in the cycle of the rise is reported. A header taken while ``link_up`` is low is not reported, and neither is a read flushed from the queue or dropped on arrival while the link is down, because the read tracker ends those reads by the link down.

From the cycle after the unit sees the link go down until it sees it come back, ``txo_npt_held_valid`` is high while a read header is still offered on TX, with its tag on ``txo_npt_held_tag``. That read can still leave, so the read tracker keeps its tag. Both sides build the reports.

.. list-table:: Read report ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
   * - ``txo_npt_sent_valid``
     - output
     - ``logic``, one-cycle pulse
   * - ``txo_npt_sent_tag``
     - output
     - ``logic [7:0]``, the bridge tag of the read (generation and index)
   * - ``txo_npt_held_valid``
     - output
     - ``logic``, level
   * - ``txo_npt_held_tag``
     - output
     - ``logic [7:0]``, the tag of the held read header

Credits
-------

The consumed counts are 8 bits for headers and 12 bits for data, and the controller's own consumption is added in the check. The whole credit port is registered before the grant check, because it arrives late in the cycle and its paths through the grant into the consumed counts and the completion buffer's job gate missed setup in the layout. A limit one cycle old never admits more than the current one. An own count one cycle old can admit a TLP that an own TLP of the controller in this cycle leaves without credit, and the recheck below holds such a header. NPD is not checked because forwarded reads carry no data.

A TLP is charged when it is granted into the issue stage, where its credits are checked with its need. Its header can then wait in the stage and the output register for as long as TX holds its ready low, and the controller may commit TLPs of its own meanwhile. As the header moves into the output register, its class is checked again against the registered limit, the consumed counts (which already hold it) and the live own counts, with no further need. It is offered only when it fits, so TX first sees every header with the own counts of the cycle before. The check ends at the output register and adds nothing to the grant, whose timing the TX ready already limits.

A posted or completion header that fails waits unoffered in the output register and is checked again in every cycle. It holds the TX stream meanwhile, which the ordering rules allow: nothing may pass a posted write, and a completion may be passed but need not be. The check may also count a TLP granted behind the waiting header, which can only delay it, and that TLP's grant needed room for both. A waiting header is dropped when the link goes down, since TX never saw it.

A read header that fails is not loaded, so the TLPs behind it pass (Ordering in the interface specification, and the PCIe ordering rules A3, A4, D3 and D4). The read is popped from its queue only when its header is loaded into the output register. From its grant until then it stays at the queue head and the read class is not granted. When it fails, its NPH charge is returned in the next cycle, it can be granted again from the cycle after, and the rotation of classes gives the posted and completion classes their turn first. The return is registered, so the own count of the controller reaches only the output register control, the queue's head flag and one flag. A read is popped at the earliest in the cycle after its grant, and the next head is ready three cycles later, so the unit issues at most one read every four cycles.

While the link is down the counts are held at zero, because flow control restarts when the link is trained again. The exception is a TLP of one beat (a read header, or a completion without data) that is still offered on TX. It keeps its header credit (NPH, or CPLH) until TX takes it. Taken in a cycle in which the port's ``link_up`` is high again, it counts against the new link's credits, and taken while ``link_up`` is low, it counts nowhere.

Engine writes on side E
-----------------------

The copy engine offers its fill writes and status writes on ``copy_txo_valid``, ``copy_txo_beat`` and ``copy_txo_desc``, in the beat format of the posted input (beat 0 carries the header, the payload starts at beat 1). The posted queue takes them between TLPs of the inbound posted stream, alternating when both wait, so the inbound writes keep their number order. An engine write carries no posted number and never waits for one, because its ``last`` flag is cleared as it enters the queue.

The unit counts engine writes as their sop enters the posted queue. Every read, completion and interrupt that reaches the unit is held at its input until the engine writes that had entered when it was first offered have left the queue or been flushed. It keeps the number of engine writes still ahead of it in a 3-bit down-counter per source, which counts only downward, so it never needs a wrapping compare. A read therefore enters the NP queue with no engine write ahead of it and keeps no count there. Interrupts also wait for the engine writes in the issue stage and the output register, because they leave beside the TX stream.

.. list-table:: Local stamp
   :header-rows: 1

   * - Item
     - Width
     - Meaning
   * - entered count
     - 3 bits
     - engine writes whose sop entered the posted queue
   * - done count
     - 3 bits
     - engine writes whose last beat was issued, or that were flushed
   * - source wait counters
     - 3 bits for each of the read input, the read-path stream, the register completions, the UR completions and the interrupt
     - engine writes still ahead of the held request

At most four engine writes are between the two counts, because the posted queue has four descriptors, so the counts take 3 bits. With one more in the issue stage and one in the output register, an interrupt waits for at most six, so the wait counters take 3 bits too. No count is kept while a request waits in a queue, so engine writes keep passing a read that waits for NP credits, however many there are.

Metadata reports on side H
--------------------------

Each posted TLP with ``internal`` and ``last`` set is the metadata write of an engine record. The unit reports each one exactly once, in the order taken, on ``txo_copy_meta_valid`` with its engine tag. ``txo_copy_meta_flushed`` is 0 when the last beat left on TX with the link up, and 1 when the write was flushed from the queues or dropped on arrival while the link was down. The tags wait in an 8-entry FIFO, since at most six writes sit between the input and the output register. When the link drops, every held tag is marked flushed and reported one per cycle, and a later metadata write is not issued until those reports are out. A metadata write whose last beat is dropped while the link is up, because its first beat arrived behind a lost TLP or while the link was down, is reported flushed in the same way. Every tag ahead of it is then already marked, so the reports stay in order.

.. list-table:: Engine ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Side
   * - ``copy_txo_valid``
     - input
     - ``logic``
     - E (tie to 0 on side H)
   * - ``copy_txo_beat``
     - input
     - ``gva_beat_t``
     - E
   * - ``copy_txo_desc``
     - input
     - ``gva_desc_t``
     - E
   * - ``txo_copy_ready``
     - output
     - ``logic``
     - E (0 on side H)
   * - ``txo_copy_meta_valid``
     - output
     - ``logic``, one-cycle pulse
     - H (0 on side E)
   * - ``txo_copy_meta_tag``
     - output
     - ``logic [7:0]``
     - H
   * - ``txo_copy_meta_flushed``
     - output
     - ``logic``
     - H

Link down
---------

``link_up`` is sampled once. While it is low every queue is flushed, arriving TLPs, completions and interrupts are taken and dropped, and each posted TLP whose sop arrives in that time pulses ``EVENT_LINK_DOWN_DROP``. Numbers of flushed and dropped writes count as done. A beat already on the TX stream stays there until it is taken, and a TLP that has started is then ended with a nullified eop beat unless its eop beat was already there. The TLP ends once, however often the link falls and rises while its beat waits: the pending abort beat ends it also when it loads in the cycle of a later fall. The interrupt register keeps a request that was already offered.

The drop is decided as the first beat of each TLP is taken, one cycle after the port's ``link_up`` has changed, so a TLP taken in the cycle of a fall is queued and then flushed, and a header loaded into the output register in that cycle is offered on TX one cycle after the fall. On side H a posted TLP with ``last`` clear completes a sealed record, and the outbound stage offers the record's metadata write (or a marker, for an abandoned record) as the next TLP, before the completing TLP can have left TX. If the sampled link is down in any cycle from the completing TLP's first beat to the cycle before the metadata write's first beat, the completing TLP was dropped or flushed, and the metadata write is dropped as well, even when the link has come back by then. It pulses ``EVENT_LINK_DOWN_DROP`` like any other drop on arrival. The posted path is empty at that point, since the link drop flushed it and nothing arrived since, so the write's number counts as done at once.

.. list-table:: Fate of a record's metadata write on side H
   :header-rows: 1

   * - Completing TLP
     - Link while the metadata write is taken
     - Metadata write
   * - dropped on arrival, cut by a link drop, or flushed
     - up or down
     - dropped and counted, reported flushed
   * - queued, no link drop until the metadata write is taken
     - up
     - queued, and flushed with the queue by a later link drop even if the completing TLP has left

Verification
------------

The unit testbench ``tb_gva_tx_order`` drives a side H instance with the existing traffic and a side E instance for the engine hooks. The tests below were added for them.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - read reports (every test of side H)
     - each read header taken by the controller while the port's ``link_up`` is high is reported in the next cycle with its tag, and nothing else is reported
   * - credits (every test of side H)
     - each header fits the credits when TX first sees it, with the limits and own counts of the cycle before and the TLPs taken before it on the present link. A TLP counts when its last beat is taken without ``nullify`` and ``link_up`` was high from its first beat on
   * - own TLP committed while a header waits
     - for a posted write, a read and a completion: the header waits in the stage behind a TLP of another class that TX holds, the controller takes the last credit of its type, and the header is not offered for 160 cycles after TX takes the TLP ahead, nor after a credit returns together with another own TLP. It leaves once a free credit returns
   * - TLP of one beat held over a link down
     - a read and a completion without data, held on TX over a link down and taken in the cycle of the fall, while down, in the cycle of the rise or later. The held read is shown to the read tracker while down, and with the partner frozen at its window after the rise, the TLPs that leave on the new link fill exactly the window, the held TLP included only when it was taken with ``link_up`` high
   * - engine metadata writes reported as sent
     - 24 metadata writes among other posted writes, each reported once in order, after its TLP left, with ``flushed`` 0
   * - engine metadata writes flushed
     - six metadata writes held by withheld posted credits and three offered while the link is down, all reported flushed, then four more reported sent after the link returns
   * - side E engine writes under withheld posted credits
     - engine and inbound writes held by withheld posted credits while reads, read-path completions, register completions and interrupts arrive every cycle, each request checked against the engine writes that left before it
   * - side E read held by withheld NP credits
     - a read behind 0 to 9 engine writes waits for NP credits while 24 more engine writes are offered behind it: all 24 pass and leave, and the read leaves once its credits return
   * - side E link down with engine writes held
     - held engine writes flushed by a link drop, and later rounds that drain without waiting for them
   * - sealed records across link flaps (also run alone with ``+records_only`` as ``tx_order_records``)
     - records of a completing TLP and a metadata write whose last beat waits 10 to 35 cycles, streamed through 40 link drops of 1 to 60 cycles. No metadata write leaves TX unless the TLP before it is its record's completing TLP, the ``EVENT_LINK_DOWN_DROP`` pulses equal the testbench's count of first beats taken while down plus metadata writes behind a lost TLP, every engine metadata write is reported once, and eight records after the flaps leave whole

The checker ``gva_tx_order_order_sva`` follows the merged posted stream and asserts that no read, completion or interrupt leaves while an engine write that entered before it is unsent. On side H it applies the fate rule of Link down on its own, so a metadata write behind a lost TLP that leaves TX fails its posted order check. ``gva_tx_order_sva`` applies the credit rule as the testbench does when TX first sees each header, judging a posted write at its last beat because its credits are returned as soon as it is known to end with ``nullify``. It also asserts that no header is offered while it waits, that nothing waits once the link has been down a cycle, that the counts while the link is down hold only a one-beat TLP still on TX, and that the held and sent reports follow TX. For the engine hooks it asserts that engine writes merge only at TLP boundaries, that at most four are between the two counts, that every metadata report matches the next metadata write taken and is flushed when that write was dropped on arrival, that on side H the TLP behind one with ``last`` clear carries the same number with ``last`` set, and that a metadata write behind a lost TLP is dropped only at a first beat and only while the posted path is empty.

Decisions
---------

The following readings of the interface specification are implemented:

- A local completion carries its first DW in ``data[31:0]`` and its second in ``data[63:32]``, and the payload is placed from lane ``lower_addr[3:2]``. A two-DW completion starting in lane 3 takes two payload beats.
- Posted writes are assumed to be at most 512 bytes, the largest payload the bridge carries.
- The max payload size must not change while posted writes are queued.
- Only posted TLPs that are dropped on arrival are counted: those that arrive while the link is down, and on side H a metadata write behind a lost TLP. TLPs flushed from the queues are not counted, so a record whose completing TLP was flushed counts once, for its metadata write, and a record whose completing TLP was dropped on arrival counts twice. Engine writes and engine metadata writes dropped this way are counted like any other.
- The fate rule relies on the outbound stage offering the metadata write or marker right behind the TLP that completes its record, which it does in the cycle after that TLP's last beat.
- A read, completion or interrupt counts the engine writes ahead of it in the first cycle it is offered.
