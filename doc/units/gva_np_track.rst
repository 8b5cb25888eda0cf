Read tracker (gva_np_track)
===========================

The read tracker takes the forwarded reads of one direction, splits each into sub-requests, gives every sub-request a bridge tag and matches the completer's completions against those tags. It feeds the accepted data to the completion buffer as a stream of 16-byte lines and tells the buffer which completion to build next. You find one instance in each read path (``gva_read_dir``), next to one completion buffer.

Structure
---------

.. list-table:: Parts of the tracker
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Role
   * - Sub-request issue (``gva_np_issue``)
     - the splitter and the sealed walker, the choice of the tag and of the sub-request of each cycle, and the output register toward ``tx_order`` (``gva_np_txo``)
   * - Splitter (``gva_np_split``)
     - holds the plain read being issued, computes the byte range of the read and the address, length and byte enables of each sub-request
   * - Sealed walker (``gva_np_seal_walk``)
     - only in the outbound read path: up to four sealed reads in progress, their metadata groups and the next host read of each (see Sealed reads)
   * - Tag table (``gva_np_tags``)
     - in flops, what the tracker looks at for every tag at once: state, generation, owner, whether data has arrived, progress and whether a next tag is chained, with the choice of the next data piece. The owner, last flag and straddle flag are loaded on a clock gate per tag. The chained tag, a copy of the owner and generation read with each completion header, and the poison of each half sit in register files.
   * - Timeout sweep (``gva_np_sweep``)
     - the microsecond counter, a register file of the send time and owner of each tag, and the pointer that visits one tag per cycle (see Completion timeout)
   * - Range and pointer tables
     - first and end byte of each tag, written at issue, and the next expected byte with the halves poisoned so far, written by each accepted completion, in register files read with a completion header
   * - Piece table
     - block, first byte and end byte of each tag in a register file, written at issue and read when a piece is chosen, in ``gva_np_select``
   * - Original-request table (``gva_np_request``)
     - one entry per outstanding read: open, ended, end pending, whether it ends with UR and whether data has been sent in flops, and in register files the requester ID, tag, TC, attributes, first and end byte, the latest stamp and the next unsent byte
   * - Completion intake (``gva_np_intake``)
     - reads the range and pointer tables with each header, checks the header in the next cycle and drives the registered line stream
   * - Completion check (``gva_np_match``)
     - tag, generation, requester ID, byte count, lower address and length of an incoming completion
   * - Request ends and selection (``gva_np_select``)
     - takes one read end per cycle, picks the next completion to build (status ends first, then ready data pieces in rotation, then a sealed piece prepared before its verdict) and holds the job register toward the buffer

A plain read is started when the splitter is idle and a request entry is free. The read stays at the head of the NP ingress queue while it is split, and ``npt_rxp_ready`` takes it in the cycle that issues its last sub-request, so the queue releases its credits only then. From the cycle after the start, the splitter issues one sub-request per cycle while a tag is free and the output register toward ``tx_order`` is empty or being taken. The sealed walker goes first: the splitter waits in a cycle in which the walker issues or takes a tag, because the walker's reads left the queue earlier. A sub-request carries the TC, attributes, poison bit, requester ID and upper address of the read and its ``desc.pnum``, with the address, length and byte enables of the sub-request and ``hdr.tag`` set to the bridge tag. The other descriptor fields are zero (``hdr.kind`` included), and the requester ID is replaced downstream. While the requester link is down, a read at the queue head is taken and dropped at once.

Sub-requests end on multiples of the smaller of 256 bytes and the completer side's max read request size, as the interface specification (section Reads) gives. The first sub-request keeps the first byte enable of the read and the last keeps its last byte enable. A one-DW sub-request has a last byte enable of zero and carries the original first (or, at the end of the read, last) byte enable. A zero-length read is forwarded as it is.

Tags and generations
--------------------

A bridge tag is ``{generation[2:0], index[4:0]}``. Index ``t`` owns completion-buffer slot ``t``, so taking a tag reserves 256 bytes of buffer space. The lowest free index is taken. With fewer tags the index is narrower, the generation sits right above it and the upper tag bits are zero (``{3'b000, generation, index[1:0]}`` at 4 tags), and a completion whose upper tag bits are not zero matches no tag.

.. list-table:: Tag states
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - FREE
     - may be issued
   * - WAIT
     - issued; data is received, waits for output, or the tag is detached from an ended read
   * - REST_ENTER
     - expired with generation 7; becomes REST at the next visit of the timeout sweep, which records the time
   * - REST
     - waits more than a full timeout period from that time, then returns to FREE with generation 0

The generation advances only when a tag is released after it expired, which happens on a completion timeout and when the completer link goes down while the tag waits for data (see Link events for the one tag that TX still offers). It does not change on ordinary reuse. A tag whose generation would wrap rests instead, so a late completion can never carry the generation of a later read on the same index. Since the generation holds while a tag waits, a copy written at issue serves the completion check. A tag goes back to FREE when the last piece of its data is committed for output, and a metadata tag when its last line has gone to the verifier. The buffer holds back any write to a line that an earlier occupant still has to read (see the completion buffer), so the tag can be issued again at once.

Completion matching
-------------------

A completion header is checked in the cycle after it is taken, when the range, pointer, owner and generation of its tag have been read from the register files. Its first data beat can be taken in that same cycle, so completions are received at the full rate. A header that arrives right after an accepted header of the same tag takes the pointer from the check instead of the register file. A completion is accepted when all of these hold:

- The index is in WAIT, not expired and not yet complete, both when the header is taken and when it is checked, and the generation matches.
- The requester ID equals the completer side's own BDF.
- With status SC, it carries data, its lower address equals the next expected byte, and its byte count equals the bytes still missing from the sub-request.
- With status SC, it either ends the sub-request with a length that covers exactly the remaining bytes, or it ends on a 64-byte boundary.

A header taken before the sweep's visit that expires its tag is therefore checked while the tag is open, and the sweep leaves the tag until the completion's last line is written (see Completion timeout). A header taken in the cycle of that visit or later is unexpected.

Anything else is dropped, pulses ``UNEXPECTED_CPL`` on ``npt_completer_events`` and puts the raw header on ``npt_completer_error``. Both are driven in the check cycle, from the header register of the check stage, and are registered by the receiver. A completion with status CA ends the read with CA, and any other non-SC status ends it with UR. Both count ``CPL_ERROR`` on the requester side. The remaining sub-requests of an ended read stay tracked but detached, and their tags are released when their data is complete or they time out. Their data is written but never read.

Completion timeout
------------------

``svc_npt_timeout_us`` is clamped to 50 to 50,000. A 16-bit counter counts the ``svc_npt_tick_us`` pulses. The timeout of a sub-request starts when its header leaves the completer side's TX, not when it is issued, because it can wait in the TX orderer behind posted writes, NP credits or a low TX ready for any time. The TX orderer reports each read header that the controller takes with the link up on ``txo_npt_sent_valid`` and ``txo_npt_sent_tag`` in the next cycle, and the tag table then writes the count (after any tick in that cycle) and the tag's owner into a register file of the timeout sweep. The second half of a sealed record is reported again when it leaves, so it gets a timeout of its own. Copy engine reads, metadata reads and data reads of sealed records leave through the same queue and are stamped the same way.

Each tag has a queued flag, set when its sub-request is issued or reissued and cleared by the report that carries its index and current generation. A report that names a tag that is not waiting, another generation or a tag that is not queued is ignored. The TX orderer drops a sub-request without a report when its link is down, so one issued while ``completer_status.link_up`` is low is not marked queued and writes its send time at issue.

A completer link down flushes the TX queue, but a read header that the TX orderer already offers in its output register stays offered and can leave once the link is back. The TX orderer shows that header on ``txo_npt_held_valid`` and ``txo_npt_held_tag`` from the cycle after the fall until the cycle of the rise, and reports it on ``txo_npt_sent_valid`` only if the controller takes it while ``link_up`` is high. The queued flags therefore survive the fall. From the cycle after the fall until the cycle of the rise (while the registered ``link_up`` is low), every queued tag that is not the held one is flushed: its flag is cleared and the tag expires. The held tag stays queued, so it does not time out before its header has left.

The sweep has a pointer that visits one tag per cycle, in index order, and reads the entry of the tag it will visit in the cycle before. A tag is timing while it is in WAIT, not expired and not yet complete, and only a timing tag that is not queued can time out. In its visit, such a tag whose age (the count minus its send time) is more than the timeout is expired. If its read is still open, the read ends with CA, stamped with ``completer_pnum_next``, and ``CPL_TIMEOUT`` is counted once for the read. Only one read can end in a cycle, so a visit that finds the end port taken by a completer error, a link down at issue or a verifier fail is repeated in the next cycle, and the pointer waits.

The visit checks the flops again and skips the tag in these cases, leaving it for the next pass:

- The tag is no longer timing, because its data has arrived, it was expired by a completer link down or it was released since the read.
- Its entry was written in the cycle of the read, by the report of a sub-request on the index, an issue while the completer link is down or the start of a rest. The read then returned the old entry.
- A link goes down in the cycle of the visit. The link-down handling ends the read.
- A header with the tag's index is in its check cycle after it was taken while the tag was timing, or a data completion accepted for the tag has not yet had its last line written. Expiring the tag then would drop data whose header was already matched, without a count. The tag keeps timing, so it expires at the first visit after the data is written if the sub-request is still incomplete.

The tag table tracks the completion being received with one entry (valid flag and tag), set when a data completion is accepted and cleared when its last line is written or the next header is taken. One entry is enough because the intake takes the next header only after the last data beat of the one before, and the clear by the next header keeps a completion without data beats from holding its tag.

A tag that needs a new generation after generation 7 goes to REST_ENTER when it is released. The sweep's next visit of the tag writes the count as the start of the rest and moves the tag to REST, and a later visit frees it with generation 0 once the rest has lasted more than the timeout. The start of a rest waits for the next pass when a send time is written in the same cycle.

A sub-request therefore times out more than the set timeout after its header left TX, and at most 2 us (one tick for the strict compare and one for the position of the report between ticks) plus one pass of the pointer (32 cycles) plus the cycles in which the end port was taken later, plus one pass for every visit that skipped the tag because a completion with its index was being checked or written. The Completer Abort leaves the completion buffer about five cycles after the expiry. With a tick in every cycle and a timeout of 50 us, 32 reads that time out together see their Completer Abort 55 to 86 cycles after their sub-request (``make test ONLY=read_dir``), inside the 50 + 2 + 48 cycles that the interface allows. The report adds one cycle after the header leaves, which only delays the timeout.

Link events
-----------

.. list-table:: Link down
   :header-rows: 1
   :widths: 20 80

   * - Side
     - Action
   * - completer
     - Every open read ends with CA stamped with ``completer_pnum_next``, every waiting tag is detached, every tag still waiting for data expires unless it is queued, and no sub-request is issued. The queued tags other than the one that TX holds expire in the next cycle. The held tag keeps its index and generation: when its header leaves on the new link, its timeout starts, and its completion is then dropped without a count and frees the index, or its timeout expires it without a CA or a count. If the controller takes the held header while the link is still down, the tag expires in the next cycle. A read taken while the link is down ends with CA at once. A read whose last piece is chosen in the cycle of the link down is not ended, because its data completion is already on its way and a CA behind it would be a second final completion.
   * - requester
     - Every read ends without a completion, and reads taken while the link is down are dropped. Outstanding tags stay tracked until their data arrives or they time out.

Stamps
------

Each request entry keeps the stamp of the latest completion accepted for the read. A data completion to the requester carries that stamp, read when the completion is chosen, so it is never older than the stamps of the completions that brought its data, nor older than an earlier completion of the same read. A completion can carry data from several completions of the completer, so it cannot always keep the stamp of one of them. A status completion (UR or CA) carries ``completer_pnum_next`` of the cycle in which it is chosen, which is never older than the completion that caused it.

Interface to the completion buffer
----------------------------------

.. list-table:: Internal ports
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Meaning
   * - ``npt_cpb_write_valid``, ``npt_cpb_write``
     - out
     - one accepted data beat: slot, line index (address bits 7:4) and data
   * - ``cpb_npt_write_stall``
     - in
     - the buffer holds the current line, so completion intake stops
   * - ``npt_cpb_job_valid``, ``npt_cpb_job``, ``npt_cpb_origin``
     - out
     - next completion to build, with the original-request fields read from the register file; ``held`` marks a sealed piece prepared before its verdict
   * - ``cpb_npt_job_ready``
     - in
     - the buffer takes the job
   * - ``npt_cpb_release``, ``npt_cpb_discard``
     - out
     - one pulse when the pass of a prepared piece commits it, or when its read ends first

The line stream is registered and carries the slot and line of every written beat, so a sealed-read verifier can be attached to it.

A job is chosen only while the job register is empty, and not in the cycle in which the buffer takes the previous one, so that the TX grant does not reach the request ends. A data job keeps the buffer busy for at least two cycles, so data loses no throughput, and status jobs go at most one every two cycles. A data job takes its byte range and poison from the piece and poison tables and its stamp from the request table, all read in the cycle after the piece is chosen. The next unsent byte of the read is written back in the cycle after the piece is committed. A status job chosen in that cycle for the same read takes the byte from the write instead of the register file.

Prepared pieces
---------------

When no piece and no status job is ready, the first piece of a sealed record whose data is all in and whose tag check has not yet reported is chosen as a prepared piece. Its job goes to the buffer marked ``held``, but its tag, read and chain are left as they are, and nothing else is chosen until the piece is committed or dropped. The pass of the record commits it: the tag is freed and the read updated as for any chosen piece, and ``npt_cpb_release`` lets the buffer send it. If the read ends first, by a fail of this record or any other end, ``npt_cpb_discard`` drops the job, the read gets its status completion, and the tag is released as a tag of an ended read. The stamp of the job is read when it is prepared, after the completions that brought its data, so the stamp rule of Stamps holds.

Copy engine reads
-----------------

The copy engine (``gva_copy``) reads through both read paths. Its reads carry ``desc.internal``, which the tracker keeps as one bit per request entry and one bit per tag, and they carry the engine's own tag in ``hdr.tag``, which the tracker returns unchanged. A requester ID never marks an engine read. Engine reads are split by the completer side's max read request size like any other read, and their completions go to the copy engine output of the completion buffer, never to ``tx_order``.

.. list-table:: Copy engine ports of the read path (``gva_read_dir``)
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Meaning
   * - ``copy_npt_valid``, ``copy_npt_desc`` (``gva_desc_t``), ``npt_copy_ready``
     - in, in, out
     - engine read of the inbound path: MRd of at most 256 bytes inside one 256-byte block, with ``internal`` set. The outbound path takes its engine reads (fill reads) from ``rxp_npt_desc`` and has this port tied off.
   * - ``cpb_copy_valid``, ``cpb_copy_beat`` (``gva_beat_t``), ``cpb_copy_desc`` (``gva_cpl_desc_t``), ``copy_cpb_ready``
     - out, out, out, in
     - completion of an engine read: header beat as on the requester output, then the data lines, address aligned

In the inbound path, the intake takes the host's reads and the engine's reads in turn when both wait. An engine read is taken only when a free tag exists for each of its sub-requests (two at a max read request size of 128 bytes when it crosses the middle of its block, otherwise one). While a host read waits at the intake, it is also taken only if the engine then holds at most 24 tags (``NUM_TAGS - NUM_TAGS / 4``, 3 at 4 tags). An engine read therefore never waits in the splitter for a tag, and the next tag that frees goes to the waiting host read. With no host read waiting, the engine can hold every tag. A host read that waits keeps the intake while the engine holds more than the cap, because tags are not taken back.

In the outbound path, fill reads come from the enclave's queue head like the enclave's own sealed reads. Once an enclave sealed read has waited at the queue head without a walker entry, an engine read is given an entry only if the engine then holds at most three of the four entries (one of two at 4 tags), until an enclave sealed read is taken. The queue head has one read at a time, so this rule only takes effect if ``rx_parse`` places an engine read at the head while an enclave read waits.

A piece of an engine read is chosen only while ``copy_cpb_ready`` is high, and so is the status completion of an ended engine read. The copy engine must drive ready without looking at valid. An inbound engine read is not split at the requester side's max payload size, so its one piece is the whole read, and it is chosen only once all its lines are in its slot. An outbound engine read leaves in record pieces (halves at a max payload size of 128 bytes), each after the tag check of its record, as for enclave reads.

A requester link down does not end engine reads, because the copy engine has no requester link. Their tags stay attached and their completions go out as usual. A completer link down ends them with a Completer Abort like any other read.

A read ends with one final completion to the copy engine. A timeout or a completer link down (also at issue) gives a Completer Abort with ``hdr.bcm`` set. A UR or CA completion from the completer, a failed tag check or a poisoned sealed completion gives a completion with ``hdr.bcm`` clear. A poisoned plain completion gives the data with ``hdr.poisoned`` set. Host and enclave completions never carry ``bcm``.

Engine read events are counted on the requester side's counters, as for the side's own reads.

The hooks add two flops per tag (the owner kind, and the wait of a joined first half), two per request entry (the owner kind and the bridge-made abort), one bit to the original-request register file, six bits to the owner register file, four flops in the walker and the count of engine tags. The cells they add are given in Area.

An inbound engine read that crosses the middle of its 256-byte block at a completer max read request size of 128 bytes is issued as two sub-requests on two tags, and the two halves are joined. The first half's piece covers the whole read and is marked last, and its tag waits (one flop per tag) until the second half's data is in. The second half is neither chained nor ever chosen. Its owner entry names the first half's slot, so its lines are written there, and its tag is free as soon as its last line is written, as for a metadata tag. The line writes take the joined fields straight from the owner file's output. The output holds the entry read at the completion's header until the next header, and the next header is taken no earlier than the cycle of the last line write, so no register keeps a copy. Lines of a second half whose read has ended stay in its own slot, because the first half's slot may already serve another read.
Parameters
----------

The tracker and its modules take ``NUM_TAGS`` and ``RECORD_BYTES`` with the product values as defaults, and gva_read_dir passes them down from gva_bridge. Every tag index, tag mask, per-tag array and register-file depth inside the tracker follows ``NUM_TAGS``, and the walker's records per page, data sub-request length, slot range, halves and verify spacing follow ``RECORD_BYTES``. The metadata groups keep eight records, because a group is one 256-byte metadata read of 32 bytes per record, and the number of groups in flight follows the tag count. ``RECORD_BYTES`` must be a power of two from 64 to 256, or elaboration stops with an error.

One more parameter sets the completion timeout: ``TIMEOUT_MIN_US``, the smallest setting that the tracker accepts (50). gva_read_dir and gva_np_track pass it to gva_np_tags and the sweep with this default, and gva_bridge leaves it there, so the product netlist does not change. Only the formal harness of the read path lowers it, to 2 us, so that with the tick in every cycle a sub-request times out within a few cycles.

The structures shared with the completion buffer and the verifier (``gva_line_write_t``, ``gva_read_job_t``, ``gva_rd_record_t``, ``gva_rd_line_t``, ``gva_rd_result_t``) and the release tag keep their product widths at every size. The tracker zero-extends its tags into them and reads only the low index bits back, because the verifier's checkers and the other read-path users declare them from the package.

.. list-table:: Sizes that follow the parameters
   :header-rows: 1

   * - Quantity
     - Product (32 tags, 256-byte records)
     - Formal (4 tags, 64-byte records)
   * - tag index bits
     - 5
     - 2
   * - walker entries and metadata groups in flight
     - 4 and 4
     - 2 and 2
   * - records per 4 KiB page
     - 16
     - 64
   * - data sub-request
     - 64 DW, or two of 32 DW at a max read request size of 128 bytes
     - 16 DW
   * - spacing of record starts while inbound records wait
     - 68 cycles
     - 20 cycles

Sealed reads
------------

The tracker of the outbound read path is built with ``SEALED_READS`` set. It then serves a read with ``desc.sealed`` and verdict ``VERDICT_SEALED`` through the sealed walker (``gva_np_seal_walk``) in place of the splitter. Without the parameter the walker is not built, and the sealed fields of the tag table are constants that synthesis removes, so the inbound read path keeps its size.

The walker takes a sealed read off the queue head in the cycle it arrives there, when one of its entries and a request entry are free, and writes the read's fields (requester ID, TC, attributes, poison, stamp, page, context, record index and byte range) into a register file indexed by the request entry. The walker's depth and its number of metadata groups follow the tag count: four reads and four groups at 32 tags, two and two at 4 tags. So metadata never holds more than half the tags, and a data read whose metadata is in can always get a tag.

A group holds the records of a read that lie in one aligned block of eight record indexes, or four when the host's max read request size is 128 bytes. A metadata sub-request reads 32 bytes per record from the metadata address of the group's first record, with byte enables 0xF. Its slot range starts at 32 times the record index modulo 8, which keeps the slot offset equal to the address bits 7:0 that the completion check compares. So line ``2p`` of the slot holds the counter and epoch of the record at position ``p`` (index modulo 8) and line ``2p + 1`` its tag. The group's lines go to the verifier's metadata slot of the group, and its tag is free once the last line is there. The slot is given back when the last record of the group starts or when the read ends.

The walker picks one step a cycle while no step is pending, for the oldest read that can take it: a second half whose first half has arrived, then a metadata read while a group is free and a tag is free, then the data read of the next record whose group has arrived. Metadata goes ahead of data, because the data reads of the oldest reads would otherwise hold every tag and the next groups would wait for a whole round trip. The pick reserves a free tag, which no other sub-request may take, and reads the read's fields, so the step is issued from the next cycle on. A data step first raises ``npt_rd_record_valid``, and the data sub-request (the whole record, or its first half at a max read request size of 128 bytes) follows in the cycle in which the verifier takes the record start, or in the first later cycle in which the output register is free. At 128 bytes, the second half is issued on the same tag once the first half has arrived. It keeps the tag's pointer and clears its completion flag, and it restarts the tag's timeout. The tag of each record is kept in a register file per read and read back one at a time for the second halves, which leave in record order.

While ``sea_npt_verify_waiting`` is high, a data step is picked only when at least four cycles for each hash block of a record have passed since the previous record start (68 cycles for 256-byte records, 20 for 64-byte records).

A record is placed at its own offset in the slot, so that the slot offset of its data equals address bits 7:0, as for metadata. A 256-byte record fills its slot. A 64-byte record at page offset 0x1C0 fills lines 12 to 15 of its slot, and its piece names block 1 and bytes 0xC0 to 0xFF. The verifier and the buffer use only the line bits within the record for the keystream. Records larger than 128 bytes are read in halves at a max read request size of 128 bytes, and smaller ones are always read whole.

The data tags of a read are chained in address order as the sub-requests of a plain read are, and a data tag becomes eligible for output only after the verifier's pass for it, or as a prepared piece before it. Its piece is the part of the read inside the record, and its job carries ``sealed`` so that the buffer decrypts it. Metadata tags are never chained and never chosen for output.

A tag is taken for any sub-request only when the verifier does not mark it busy and no release for it is still queued. The walker also skips the slots that the buffer is reading or is about to read, because the verifier rewrites the keystream of the slot when the next record starts on it.

A read leaves the walker in the cycle after its last data read (or last second half) is issued, or at most two cycles after its end is decided: its end sets ``request_ended_q`` in the next cycle, and the entry, its metadata slots and its pending step are cleared in the cycle after. A record start stays offered until the verifier takes it, even when its read ends meanwhile, because the record port is a valid/ready handshake. The walker keeps the end with the pending step, and a record whose read has ended never gets its data sub-request: the step is dropped (``walk_drop``) and its tag goes to the verifier as a release. Tags of the read that have data outstanding stay detached until the data arrives or they time out, and their data is written but never shown. The keystream buffer has one entry per tag, so a tag's keystream is free when the tag is. A read taken while the completer link is down is ended with CA through the end port, one a cycle.

.. list-table:: Verifier ports of the tracker
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Meaning
   * - ``metadata_base``, ``metadata_size_log2``
     - in
     - metadata region of side E, as the outbound sealing stage gets it
   * - ``npt_rd_record_valid``, ``npt_rd_record``, ``rd_npt_record_ready``
     - out, out, in
     - record start: data tag, metadata slot, position, context and record index
   * - ``npt_rd_line_valid``, ``npt_rd_line``, ``rd_npt_line_ready``
     - out, out, in
     - every line of a metadata or data tag in the cycle it is written, with kind, tag, metadata slot and line index
   * - ``rd_npt_result_valid``, ``rd_npt_result``, ``npt_rd_result_ready``
     - in, in, out
     - pass or fail of a record; ready is high only for a live data tag, and low while a completer error or a link down at issue takes the end port
   * - ``npt_rd_release_valid``, ``npt_rd_release_tag``
     - out
     - one pulse per record start, when the tracker is done with the record (see below), one tag per cycle in index order
   * - ``rd_npt_busy``
     - in
     - tags that no sub-request may take

A line of a sealed tag is written and shown only while ``rd_npt_line_ready`` is high. Otherwise the line-write stage holds and the intake stops taking completions, as for a buffer stall. Lines of a tag whose read has ended are written but not shown. A line that was offered stays offered, with the kind and metadata slot of its first cycle, until the verifier takes it, even when its read ends or its tag expires meanwhile. The release of a tag waits while one of its lines is offered, so the verifier always queues the line ahead of the release. Metadata lines are not written into the buffer banks.

A fail result for a live data tag ends its read with CA. So do a poisoned completion and a UR or CA completion of a metadata or data tag, whatever status the completer sent. A poisoned sealed completion counts ``POISON_DROP`` on the requester side, and a UR or CA status counts ``CPL_ERROR``, only when the completion ends its read. A completion of a tag that is detached, or of a read that has already ended, counts nothing, so a sealed read counts one case however many of its completions carry one. The end port serves a completer error or poison first, then a link down at issue, then a verifier fail, then a timeout.

Each record start gets exactly one release, queued in the cycle after the first of these events: the record's last piece is committed, its read ends or a link goes down, or its step is dropped without a data read. A result is taken only for a live data tag. A result for a record whose data read has not yet been issued waits for the issue, and a result for a tag whose read has ended waits for the release that is already queued, which withdraws it. The verifier counts a failure when a fail result is taken, so a read counts one failure, for the record that ends it.

The request table shows an end from the cycle after it, so the walker also matches the sources of an end in the current cycle (a completer error or sealed poison, a failing result of a live tag and a timeout, each with its read) and a requester link fall, and it issues nothing while the completer link is down. It issues no step of a read in the cycle of its end, and a step waits a cycle more when its read's end loses the end port. The splitter also waits in that cycle, so that the end port reaches only the issue strobes. No host read of a sealed read is issued once it has ended, and its status completion does not wait for the host reads issued before the end, which can still leave the completer side's TX after it.

Walker modules
~~~~~~~~~~~~~~

The walker is built from two modules. gva_np_seal_walk keeps the reads in progress, picks and issues the steps and drives the record starts, and it instantiates gva_np_seal_groups, which keeps the metadata slots.

.. list-table:: Metadata group ports (gva_np_seal_groups)
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``entry_retire``, ``group_first``
     - in
     - entries that retire in this cycle, and the first record of each entry's current data group
   * - ``group_hit``, ``group_slot``
     - out
     - whether the current group of each entry has arrived, and its slot
   * - ``slot_free_any``, ``slot_free``
     - out
     - a free slot for the next metadata read, the lowest first
   * - ``open_valid``, ``open_slot``, ``open_entry``, ``open_first``, ``open_tag``
     - in
     - a metadata read issued into a free slot, with its entry, first record and tag
   * - ``close_valid``, ``close_slot``
     - in
     - the data read of a group's last record is issued, so the slot is given back
   * - ``meta_done``, ``line_tag``, ``line_meta_slot``
     - in, in, out
     - the last line of a metadata tag is in, and the slot of the group that a line's tag reads

The walker's part of the read property is proven on these two modules at 4 tags and 64-byte records (see the formal proofs, section Sealed walker), and ``gva_np_seal_walk_sva`` checks the same rules in the sealed read-path testbenches.

Area
----

The figures are those of synthesis at the ASAP7 slow corner with a clock of 1,876 ps (``make synth``). Register-file macros are not counted. The flop groups are those of the whole-design netlist, before the tag table was rebuilt around the timeout sweep and after, in the outbound (sealed) and inbound (plain) read paths.

.. list-table:: Largest flop groups of the read paths
   :header-rows: 1
   :widths: 46 14 14 13 13

   * - Group
     - outbound before
     - outbound after
     - inbound before
     - inbound after
   * - tag start phase (``since_q``, clock-gated), now an issue time in the sweep's register file
     - 192
     - 0
     - 192
     - 0
   * - tag owner (``request_q``, clock-gated, compared by every tag at a read's end)
     - 160
     - 160
     - 160
     - 160
   * - line write stage (``write_q``, clock-gated)
     - 137
     - 137
     - 137
     - 137
   * - completion header of the check stage (``check_header_q``)
     - 128
     - 128
     - 47
     - 47
   * - sub-request output register (``txo_sub_q``, clock-gated)
     - 107
     - 107
     - 107
     - 107
   * - tag generation (``tag_gen_q``)
     - 96
     - 96
     - 96
     - 96
   * - tag state (``tag_state_q``)
     - 64
     - 64
     - 64
     - 64
   * - due flags (``tag_due_q``)
     - 32
     - 0
     - 32
     - 0
   * - timeout phase counter and due pick, now the sweep's counter, pointer and stale flag
     - 28
     - 22
     - 28
     - 6
   * - all flops of the read path
     - 2,225
     - 1,995
     - 1,742
     - 1,496

In the inbound path the sweep's microsecond counter does not appear, because synthesis merges it with the identical counter of the outbound path.

.. list-table:: Cells
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - before
     - after
     - worst slack after
   * - gva_read_dir alone, plain (inbound, the default parameters, ``make synth``)
     - 8,920
     - 8,097
     - +9 ps
   * - gva_read_dir alone with ``SEALED_READS`` (outbound, the same synthesis with that parameter set)
     - 13,605
     - 12,850
     - +8 ps
   * - both read paths, the sum of the two
     - 22,525
     - 20,947
     -
   * - both read paths in the whole design, synthesized as in ``make synth`` but with gva_read_dir kept as a block (outbound and inbound)
     - 23,360 (14,506 and 8,854)
     - 21,961 (13,772 and 8,189)
     - +28 ps for the whole design
   * - whole design (``make synth``)
     - 140,189
     - 138,689
     - missed by 0 ps, on a path of the inbound sealing stage

The sweep removed the per-tag start phases, the due flags and their compares (about 530 cells a path), and selecting each shared per-tag or per-read condition once instead of field by field removed about 300 more. The budget of 15,000 cells for both paths is not met. What remains in flops is what the tracker must see for every tag at once. The owner of each tag is compared by every tag when a read ends, so that its tags are detached in that cycle, and it is selected in the cycle in which a piece is chosen, because the request table reads its own register files with it in that cycle. The generation is selected in the cycle of an issue, whose tag is chosen in the same cycle. Moving either into a register file needs a cycle more at selection or issue, or a read end that reaches its tags later. The other large items are the check and write stages of the intake and the sealed walker.

The tables predate the sweep's skip of a tag whose completion is being received. In the synthesis of gva_read_dir alone with the default parameters, as ``make synth`` runs it, the skip adds 7 flops and 49 cells (7,992 to 8,041 cells), and the worst path, which does not pass through it, keeps a positive slack (+9 ps).

The copy engine hooks took the inbound build from 7,818 to 9,187 cells and the outbound build from 12,501 to 13,549. The joined fields of the owner file were then kept in a six-flop hold from the check to the last line write, beside a copy of the check stage's valid flag. That hold is gone, because the owner file's output already holds the fields for the whole completion, and in the outbound build the joined fields are tied off, because reads are never joined there. The remaining hooks are flops that every tag or read entry needs at once (owner kind, joined first half, bridge-made abort) and the intake's choice between host and engine reads.

.. list-table:: Copy engine hooks, synthesized alone (``tools/synth.sh``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - with the hold
     - without it
     - worst slack after
   * - gva_read_dir, inbound
     - 9,187 cells, 1,737 flops
     - 9,075 cells, 1,731 flops
     - +27 ps
   * - gva_read_dir with ``SEALED_READS``, outbound
     - 13,549 cells, 2,192 flops
     - 13,596 cells, 2,186 flops
     - +16 ps

The outbound build lost the same six flops but gained 47 cells, which is within the spread that synthesis shows for a change that removes no logic from a timed path. Its slack went from +4 ps to +16 ps.

.. list-table:: Largest flop groups with the copy engine hooks, in both builds
   :header-rows: 1
   :widths: 52 12 12 12 12

   * - Group
     - outbound before
     - outbound after
     - inbound before
     - inbound after
   * - line write stage (``u_intake.write_q``)
     - 137
     - 137
     - 137
     - 137
   * - completion header of the check stage (``u_intake.check_header_q``)
     - 128
     - 128
     - 128
     - 128
   * - sub-request output register (``u_txo.txo_sub_q``)
     - 123
     - 123
     - 123
     - 123
   * - per-tag owner kind (``gen_issue_fields[*].internal_q``)
     - 32
     - 32
     - 32
     - 32
   * - joined first half waiting (``tag_partner_q``)
     - 0
     - 0
     - 32
     - 32
   * - owner kind and bridge-made abort of each read (``request_internal_q``, ``end_bcm_q``)
     - 64
     - 64
     - 64
     - 64
   * - hold of the joined fields (``write_join_slot_q``, ``write_silent_q``)
     - 6
     - 0
     - 6
     - 0

Design decisions
----------------

.. list-table:: Readings and choices
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Choice
   * - completer link down
     - the tags that were waiting for data advance their generation as on a timeout, so a completion left in the receive path cannot match a later read. The tag of the read header that TX still offers keeps its generation until its completion or its timeout, because that header can still leave on the next link.
   * - completion status other than SC, UR or CA
     - ends the read with UR
   * - completion of a sub-request that stops short of a 64-byte boundary without ending it
     - treated as unexpected, because a line could otherwise be written by two completions
   * - completion timeout
     - counted once per read, on the sub-request that ends it
   * - poison or completer error of a sealed read
     - counted once per read, on the completion that ends it, and not at all after another case has ended it
   * - host reads of an ended sealed read still on their way to TX
     - left to leave, even after the Completer Abort, since ``tx_order`` cannot take a request back from its queue, and tracked as detached tags
   * - walker step of a read that ends in the cycle of its issue
     - held by the sources of the end and dropped in the next cycle, so that no host read of an ended read is issued. Only the issue strobes take those sources, and the splitter and the issue multiplexers follow the step before the end check.
   * - data completion stamp
     - latest stamp accepted for the read when the completion is chosen (see Stamps)
   * - tag reuse
     - a tag is free when its last piece is committed, and the buffer holds back writes that would overtake the reads of the previous occupant
   * - metadata slot range
     - starts at 32 times the record index modulo 8 rather than at 0, so the completion check needs no offset for a group that starts inside its block
   * - second halves
     - issued in record order, from a table of the tags of the read's records, since the pieces leave in that order anyway
   * - record start of a read that ends while the start waits
     - the start is held until the verifier takes it, and then released without a data read, so that the record port keeps the handshake rule and no host read leaves after its read has ended
   * - release of an ended read's tags
     - sent when the read ends rather than when each tag leaves WAIT, so that results of the read's other records are withdrawn before they are counted
   * - sub-request on a busy tag
     - the second half of a record is issued on its own tag while the verifier marks the tag busy
   * - pass before the second half
     - dropped at the second half's issue, because a pass covers the whole record
   * - metadata tag
     - free once the group's lines are with the verifier, which keeps them in its metadata slot, so metadata holds tags for a round trip only
   * - metadata and data steps
     - metadata goes first across all reads, limited by the four groups, so the next groups are read while data of earlier records is in flight
   * - prepared piece
     - only when nothing else is ready, and alone until its verdict, so that its bookkeeping can wait for the pass without a second commit port
   * - end of a read chosen in the cycle of its last piece
     - the piece is committed and the end is not taken, as before; a prepared piece whose read ends first is dropped

Verification
------------

Both read-path testbenches end with races against the timeout sweep (phase ``sweep races``). A race pauses the model, holds the microsecond tick, brings a 16-byte read to the age of the timeout and gives the last tick right before the sweep's visit of its tag. A completer link down, the read's only completion, or the issue of a new read on the same index after the old send time there has aged, then lands at every offset from three cycles before to three cycles after the visit. The completion comes twice: a 16-byte one whose header is checked at the offset, and a 64-byte one (four data beats) whose header is taken at the offset. Each read must get exactly one final completion, the link-down races must end in a Completer Abort, and the new read must not time out. A completion whose header is taken before the visit must be forwarded, and one taken in the cycle of the visit or later must end the read with a Completer Abort and count ``UNEXPECTED_CPL`` once. Without the sweep's skip of a tag whose completion is being received, the 16-byte completion checked one cycle before or in the cycle of the visit, and the 64-byte completion at all three offsets before it, ended in a Completer Abort with no count, and the checker's assertion on accepted completions (below) also failed twice in the requester link-down phase (``make test ONLY='^read_dir\.s1$'``). The sealed testbench runs the races with plain reads in the build with sealed reads. In a trial with the stale-read check of the sweep removed, the new read issued one cycle before the visit was ended at once in ``tb_gva_read_dir``, and the random phases of both testbenches failed too.

Both testbenches model the completer side's TX as sending a sub-request in the cycle it is taken with the link up and reporting it in the next cycle, and a race starts its ticks only after that report. ``tb_gva_read_dir`` also holds TX ready low for 0, 3, 279 and 2,000 cycles after a 4-DW sub-request is offered, with a time base of 10 cycles and a timeout of 85 us, and the completer never answers (phase ``timeout after a held sub-request``, also run alone as ``read_dir_held_tx``). The Completer Abort must come more than 850 cycles and at most 918 cycles after the sub-request was taken. The measured delays are 892, 860, 872 and 859 cycles. With the send time written at issue, as before, the holds of 279 and 2,000 cycles gave 584 and -1,125 cycles (the abort came before the sub-request left), so the phase fails on that design.

Phase ``header held at TX across a link down`` of ``tb_gva_read_dir`` (also run in ``read_dir_held_tx``) lets the model of TX keep the first sub-request it takes in its output register and queue a second one behind it, then takes the completer link down for 30 cycles. The queued tag must be expired in the cycle after the fall and come back with the next generation (or rest after generation 7), and the held tag must stay waiting, detached and queued with its generation. TX then sends the held header after the rise, and the completer either answers it, after which the index must be free with the same generation, or never answers, after which the tag must wait until its timeout and then take the next generation. In a third case TX takes the held header while the link is still down, and the tag must expire at once. The first two cases run again with a copy engine read as the held one, whose Completer Abort (with ``bcm``) goes to the copy engine. Each read must get exactly one Completer Abort, and no unexpected completion, completer error or timeout may be counted. On a copy of the tracker that does not spare the held tag, the phase fails 19 checks in all five cases (seed 1), and the tag table's checker fails ``a_held_kept`` and ``a_end_cause`` five times each.

The tracker's checker counts microsecond ticks per tag from the report of its sub-request (or its issue while the completer link is down) and asserts that the sweep steps one tag per cycle and repeats a visit only while the end port is taken, that it acts only on a tag still timing in its flops whose entry was not written in the cycle of the read and never in a link-down cycle, that a tag is expired only after its sub-request has left and a tag is expired or a rest ends only after more than the timeout, that no tag is expired while a data completion accepted for it has not had its last line written, and that no tag whose sub-request has left waits for data more than four passes past its timeout. The tag table's checker follows each occupancy the same way, with the queued flag kept across a completer link fall and cleared in a later cycle of the link down unless TX holds the header. It asserts the rules of the held header (shown only while the registered link is down, only from the cycle after a fall, unchanged while shown, and naming a tag still queued at the fall, with reports only of headers taken while the link was up), that the held tag stays queued and unexpired, that every other tag expired by the link is expired from the next cycle, and that a held tag keeps its generation while it waits and after an end without expiry, which is then its completion. It also checks the owner read for a timeout, the owner and generation read with a completion header and the chained tag read when a piece leaves against the values written for the tag.

The sealed read path of the tracker and the completion buffer is tested by ``tb_gva_read_dir_sealed`` (``make test ONLY=read_sealed``), with a stub in place of the verifier. Among its phases, the completer link goes down and comes back three times with the walker full, with metadata reads out, with data reads out and with records waiting for their verdicts, and a load of 4 KiB and random sealed reads with plain reads between them must then complete. In another phase every record of twelve reads fails, and the stub checks that exactly one fail is taken for each read. The stub also checks that every record start gets exactly one release, and one data read unless the release comes first. The testbench sends each sub-request on a model of the link after a random delay and reports it on ``txo_npt_sent_valid`` as it leaves. It checks that a line offer holds until it is taken, that no sub-request of a sealed read is issued in or after the cycle in which the read ended, and that a sealed read counts one poison drop or completer error, for the completion that ends it. A sub-request counts as issued in the cycle before it first shows on ``npt_txo_valid``. A read ends at the end port (``end_valid`` and ``end_request``, which the testbench reads through the hierarchy), at a completer link fall, and at a requester link fall unless it is a copy engine read. Phase ``one count per read`` reads two records whose data completions are all poisoned, all UR or all CA, and phase ``middle record fails`` runs 4 KiB reads that fail on one record, some of them right after its record start, with the line port ready a quarter of the time and up to 40 cycles on the link model.

Phase ``end races`` (run alone with ``+end_races_only``) ends a sealed read in the cycle in which the walker would issue its next step, and at every offset from three cycles before to three cycles after it. The read ends by a UR or CA completion, a poisoned completion, a verifier fail, a timeout, a completer link fall or a requester link fall, and the step is the metadata read of its second group, a data read in the cycle of its record start, a data read after its record start, or a second half at a max read request size of 128 bytes (not built at 64-byte records). The testbench keeps the step waiting at a gate that it opens in a planned cycle: the record start's ready for the first data read, and TX ready with the read's previous step in the output register for the others. A completion or result of an earlier step of the read, which the model holds back, ends it at the planned cycle, and the timeout races hold the microsecond tick so that only that step's tag ages past the timeout at the sweep's visit. For the metadata race, one-record reads hold every metadata slot but one, so the second group waits for the first to close. A step planned before the end must be issued in the cycle in which its gate opens, and a step planned in or after the end is never issued. The Completer Abort must leave within 64 cycles of the end (at most 40 in the runs of seeds 1 to 9), also in six further races in which TX stays held 300 cycles past the end, and a later sealed read and a plain read must go on. The step of a copy engine read must be issued at its gate across a requester link fall. Eight more races offer the fail of a read's first record in the cycle in which a UR or poisoned completion of its second record ends the read, and one to three cycles later, and the verifier must take no fail for that read. On the design before the walker took the end port, which could issue a step in the cycle of its read's end and held a sealed Completer Abort until the host reads issued up to the end had left, every race of an enclave read at offset 0 failed, and a timeout, completer error, poisoned completion or verifier fail with TX held took its Completer Abort past the 64 cycles.

Both testbenches mix copy engine reads with the side's own reads. In ``tb_gva_read_dir`` they arrive on the engine port at max payload sizes of 128 and 512 bytes with completer completions split at 64 and 128 bytes, and at a max read request size of 128 bytes, and each must reach the copy engine as one completion of the whole read with its engine tag. A phase stalls the copy engine while 60 host reads and 40 engine reads of 256 bytes arrive. The host reads must all complete past the stalled engine, the engine must hold at most 24 tags while a host read waits, and it must hold all 32 once none waits. Further phases check the completer's UR and CA, poison and timeout of engine reads (``bcm`` set only on the timeout), a completer link down (Completer Abort with ``bcm``) and a requester link down, across which engine reads must still complete with their data. In ``tb_gva_read_dir_sealed`` half of the sealed reads of four phases are fill reads of whole records, which must leave only on the copy engine output in pieces of at most 256 bytes within one record, and enclave reads must complete while the copy engine is stalled with one fill record waiting.

The testbench takes ``NUM_TAGS`` and ``RECORD_BYTES`` as parameters with the product values as defaults, and its model follows them. ``tb_gva_read_dir_sealed_formal`` runs it at 4 tags and 64-byte records (``make test ONLY=read_sealed_formal``). There the walker holds two reads, the throughput phase times two 4 KiB reads, and its figure (1.87 Gb/s with seed 1) is printed and not checked, because the target is for the product sizes. The phases that fill the walker with completions held send single plain sub-requests beside the sealed reads at those sizes, because a long plain read would hold the queue head with every tag taken. The tracker's assertion checker (``gva_np_track_sva``), the completion buffer's checker and the final-completion checker are bound there too. The tracker's checker takes ``NUM_TAGS`` and ``RECORD_BYTES`` from the tracker it is bound to, so its tag ports follow the tag count and its check of the record-start spacing expects 20 cycles at 64-byte records and 68 at 256. With seeds 1 and 2 no record start comes exactly 20 cycles after the previous one while inbound records wait, so that check also passed when its threshold was raised to 21 cycles for a trial run, and it does not show that the walker keeps the spacing to the cycle at this size.
