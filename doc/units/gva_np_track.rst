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
   * - Splitter (``gva_np_split``)
     - holds the read being issued, computes the byte range of the read and the address, length and byte enables of each sub-request
   * - Tag table (``gva_np_tags``)
     - state, generation, owner, whether data has arrived, progress, poison, starting phase, due flag and whether a next tag is chained, in flops, with the timeout compare and the choice of the next data piece. The chained tag itself sits in a register file, read when the last piece of a tag is chosen, and it becomes the head in the next cycle. The owner, last flag, straddle flag and starting phase are loaded on a clock gate per tag.
   * - Range and pointer tables
     - first and end byte of each tag, written at issue, and the next expected byte, written by each accepted completion, in register files read with a completion header
   * - Piece table
     - block, first byte and end byte of each tag in a register file, written at issue and read when a piece is chosen
   * - Original-request table (``gva_np_request``)
     - one entry per outstanding read: open, ended, end pending, end status and whether data has been sent in flops, and in register files the requester ID, tag, TC, attributes, first and end byte, the latest stamp and the next unsent byte
   * - Completion intake (``gva_np_intake``)
     - reads the range and pointer tables with each header, checks the header in the next cycle and drives the registered line stream
   * - Completion check (``gva_np_match``)
     - tag, generation, requester ID, byte count, lower address and length of an incoming completion
   * - Selection
     - picks the next completion to build, status ends first, then ready data pieces in rotation

A read is started when the splitter is idle and a request entry is free. The read stays at the head of the NP ingress queue while it is split, and ``npt_rxp_ready`` takes it in the cycle that issues its last sub-request, so the queue releases its credits only then. From the cycle after the start, the splitter issues one sub-request per cycle while a tag is free and the output register toward ``tx_order`` is empty or being taken. A sub-request carries the TC, attributes, poison bit, requester ID and upper address of the read and its ``desc.pnum``, with the address, length and byte enables of the sub-request and ``hdr.tag`` set to the bridge tag. The other descriptor fields are zero (``hdr.kind`` included), and the requester ID is replaced downstream. While the requester link is down, a read at the queue head is taken and dropped at once.

Sub-requests end on multiples of the smaller of 256 bytes and the completer side's max read request size. The interface specification (section Reads) asks for sub-requests that end on 256-byte boundaries and are no larger than the max read request size, which cannot both hold when that size is 128 bytes, so the tracker then splits on 128-byte boundaries. The first sub-request keeps the first byte enable of the read and the last keeps its last byte enable. A one-DW sub-request has a last byte enable of zero and carries the original first (or, at the end of the read, last) byte enable. A zero-length read is forwarded as it is.

Tags and generations
--------------------

A bridge tag is ``{generation[2:0], index[4:0]}``. Index ``t`` owns completion-buffer slot ``t``, so taking a tag reserves 256 bytes of buffer space. The lowest free index is taken.

.. list-table:: Tag states
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - FREE
     - may be issued
   * - WAIT
     - issued; data is received, waits for output, or the tag is detached from an ended read
   * - REST
     - timed out with generation 7; waits a full timeout period, then returns to FREE with generation 0

The generation advances only when a tag is released after it expired, which happens on a completion timeout and on completer link down. It does not change on ordinary reuse. A tag whose generation would wrap rests instead, so a late completion can never carry the generation of a later read on the same index. A tag goes back to FREE when the last piece of its data is selected for output. The buffer holds back any write to a line that an earlier occupant still has to read (see the completion buffer), so the tag can be issued again at once.

Completion matching
-------------------

A completion header is checked in the cycle after it is taken, when the range and pointer of its tag have been read from the register files. Its first data beat can be taken in that same cycle, so completions are received at the full rate. A header that arrives right after an accepted header of the same tag takes the pointer from the check instead of the register file. A completion is accepted when all of these hold:

- The index is in WAIT, not expired and not yet complete, both when the header is taken and when it is checked, and the generation matches.
- The requester ID equals the completer side's own BDF.
- With status SC, it carries data, its lower address equals the next expected byte, and its byte count equals the bytes still missing from the sub-request.
- With status SC, it either ends the sub-request with a length that covers exactly the remaining bytes, or it ends on a 64-byte boundary.

Anything else is dropped, pulses ``UNEXPECTED_CPL`` on ``npt_completer_events`` and puts the raw header on ``npt_completer_error``. Both are driven in the check cycle, from the header register of the check stage, and are registered by the receiver. A completion with status CA ends the read with CA, and any other non-SC status ends it with UR. Both count ``CPL_ERROR`` on the requester side. The remaining sub-requests of an ended read stay tracked but detached, and their tags are released when their data is complete or they time out. Their data is written but never read.

Completion timeout
------------------

``svc_npt_timeout_us`` is clamped to 50 to 50,000. The timeout is cut into 32 phases. A phase lasts the timeout divided by 32 in ``svc_npt_tick_us`` pulses, and a 5-bit remainder accumulator lengthens a phase by one pulse whenever it carries, so any 32 phases in a row last exactly the timeout. A 6-bit phase number advances on each phase.

Each tag records the phase number (after any advance in that cycle) when it is issued and when it starts to rest. In every cycle every tag compares its record with the phase number minus 33, so a tag is due more than one timeout and at most one phase after it was issued. The compare cannot miss a tag however short a phase is, because the phase number holds for at least one cycle. A tag in WAIT that becomes due sets a due flag, and a resting tag that becomes due returns to FREE with generation 0 at once.

The first due tag in WAIT whose data is incomplete is expired in each cycle. If its read is still open, the read ends with CA, stamped with ``completer_pnum_next``, and ``CPL_TIMEOUT`` is counted once for the read. Only one read can end in a cycle, so a timeout waits a cycle when a completer error or a link down at issue ends a read in the same cycle. The due flags keep every waiting timeout until it is taken.

A sub-request therefore times out after more than the set timeout and at most one phase (the timeout over 32, plus one pulse) later, plus one cycle for each tag that became due in the same phase and is taken first. The Completer Abort leaves the completion buffer about five cycles after the expiry. With a tick in every cycle and a timeout of 50 us, 32 reads that time out together see their Completer Abort 57 to 58 cycles after their sub-request, inside the 62.5 cycles that the interface allows.

Link events
-----------

.. list-table:: Link down
   :header-rows: 1
   :widths: 20 80

   * - Side
     - Action
   * - completer
     - Every open read ends with CA stamped with ``completer_pnum_next``, every tag still waiting for data expires, and no sub-request is issued. A read taken while the link is down ends with CA at once. A read whose last piece is chosen in the cycle of the link down is not ended, because its data completion is already on its way and a CA behind it would be a second final completion.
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
     - next completion to build, with the original-request fields read from the register file
   * - ``cpb_npt_job_ready``
     - in
     - the buffer takes the job

The line stream is registered and carries the slot and line of every written beat, so a sealed-read verifier can be attached to it.

A data job takes its byte range from the piece table and its stamp from the request table, both read in the cycle after the piece is chosen. The next unsent byte of the read is written back in that same cycle. A status job chosen in that cycle for the same read takes the byte from the write instead of the register file.

Sealed reads
------------

The tracker of the outbound read path is built with ``SEALED_READS`` set. It then serves a read with ``desc.sealed`` and verdict ``VERDICT_SEALED`` through the sealed walker (``gva_np_seal_walk``) in place of the splitter. Without the parameter the walker is not built, and the sealed fields of the tag table are constants that synthesis removes, so the inbound read path keeps its size.

The walker owns the read from its start until the issue of its last data sub-request, which is also when ``npt_rxp_ready`` takes the read from the queue. It reads the metadata of the records in groups. A group holds the records of the read that lie in one aligned block of eight record indexes, or four when the host's max read request size is 128 bytes. A metadata sub-request reads 32 bytes per record from the metadata address of the group's first record, with byte enables 0xF. Its slot range starts at 32 times the record index modulo 8, which keeps the slot offset equal to the address bits 7:0 that the completion check compares. So line ``2p`` of the slot holds the counter and epoch of the record at position ``p`` (index modulo 8) and line ``2p + 1`` its tag. At most four groups are read at a time, one per metadata slot, so three are read ahead of the record whose data is next.

A record is started when the metadata of its group has been written and shown to the verifier. The walker first holds a free tag and waits until the output register toward tx_order is empty, then raises ``npt_rd_record_valid``. The data sub-request (the whole 256-byte record, or its first half at a max read request size of 128 bytes) is issued in the cycle in which the verifier takes the record start. When the last record of a group has started, the metadata slot and its tag are freed. At 128 bytes, the second half is issued on the same tag, in record order, once the first half has arrived. It keeps the tag's pointer and clears its completion flag, and it restarts the tag's timeout.

The data tags of a read are chained in address order as the sub-requests of a plain read are, and a data tag becomes eligible for output only after the verifier's pass for it. Its piece is the part of the read inside the record, and its job carries ``sealed`` so that the buffer decrypts it. Metadata tags are never chained and never chosen for output.

A tag is taken for any sub-request only when the verifier does not mark it busy and no release for it is still queued. The walker also skips the slots that the buffer is reading or is about to read, because the verifier rewrites the keystream of the slot when the next record starts on it.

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
     - pass or fail of a record; ready is low while a completer error or a link down at issue takes the end port
   * - ``npt_rd_release_valid``, ``npt_rd_release_tag``
     - out
     - one pulse each time a data tag leaves WAIT, one tag per cycle in index order
   * - ``rd_npt_busy``
     - in
     - tags that no sub-request may take

A line of a sealed tag is written and shown only while ``rd_npt_line_ready`` is high. Otherwise the line-write stage holds and the intake stops taking completions, as for a buffer stall. Lines of a tag whose read has ended are written but not shown. Metadata lines are not written into the buffer banks.

A fail result for a live data tag ends its read with CA. So do a poisoned completion and a UR or CA completion of a metadata or data tag, whatever status the completer sent. A poisoned sealed completion counts ``POISON_DROP`` on the requester side, and a UR or CA status counts ``CPL_ERROR`` as for plain reads. The end port serves a completer error or poison first, then a link down at issue, then a verifier fail, then a timeout. A result for a tag that is not a live data tag is taken and ignored.

Design decisions
----------------

.. list-table:: Readings and choices
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Choice
   * - max read request size of 128 bytes
     - sub-requests end on 128-byte boundaries, since a 256-byte boundary cannot be kept
   * - completer link down
     - the tags that were waiting for data advance their generation as on a timeout, so a completion left in the receive path cannot match a later read
   * - completion status other than SC, UR or CA
     - ends the read with UR
   * - completion of a sub-request that stops short of a 64-byte boundary without ending it
     - treated as unexpected, because a line could otherwise be written by two completions
   * - completion timeout
     - counted once per read, on the sub-request that ends it
   * - data completion stamp
     - latest stamp accepted for the read when the completion is chosen (see Stamps)
   * - tag reuse
     - a tag is free when its last piece is chosen, and the buffer holds back writes that would overtake the reads of the previous occupant
   * - metadata slot range
     - starts at 32 times the record index modulo 8 rather than at 0, so the completion check needs no offset for a group that starts inside its block
   * - second halves
     - issued in record order, from a table of the tags of the read's records, since the pieces leave in that order anyway
   * - record start withdrawn
     - ``npt_rd_record_valid`` falls without a transfer when the read ends or the completer link goes down while the start waits
   * - sub-request on a busy tag
     - the second half of a record is issued on its own tag while the verifier marks the tag busy
   * - pass before the second half
     - dropped at the second half's issue, because a pass covers the whole record
