gva_copy
========

The copy engine moves whole records between enclave memory and the sealed LUT segments of side E. Software places 32-byte descriptors in a ring in enclave memory and writes the producer index. The engine fetches the descriptors, issues their requests as an internal requester of the existing paths, writes a status word back into each descriptor in ring order and advances the consumer index. It holds no data. The beats of a record pass from the completion buffer to the next path without a register, and only the header is rewritten.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Role
   * - ``gva_copy``
     - the submodules and the two address RAMs
   * - ``gva_copy_regs``
     - registers at 0x700 to 0x71C and the response to svc(E)
   * - ``gva_copy_ring``
     - fetch, descriptor intake and format check, descriptor start, retire with the status write, stop and drain
   * - ``gva_copy_slots``
     - progress of the four descriptors in flight: records issued and outstanding, first failure, tags in flight
   * - ``gva_copy_issue``
     - descriptor fetches, spill reads and fill reads, with one request register for a spill or fill read
   * - ``gva_copy_spill``
     - enclave read completions, which are descriptors or spill records, and the merge of spill writes and fill reads toward rx_parse(E)
   * - ``gva_copy_fill``
     - fill completions and the merge of fill writes and status writes toward tx_order(E) P

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``svc_copy_valid``, ``svc_copy_req``
     - in
     - forwarded register request (``gva_sec_req_t``), one-cycle pulse
   * - ``copy_svc_rsp_valid``, ``copy_svc_rdata``
     - out
     - response in the cycle after every request, read data zero for writes and for offsets that the engine does not own
   * - ``ectl_copy_status``
     - in
     - enclave link up and bus master enable; the size fields are not used
   * - ``hctl_copy_link_up``
     - in
     - host link up, not used, because host link down reaches the engine through the reports
   * - ``rxp_copy_pnum``
     - in
     - posted number of the inbound flow, stamped on every enclave read
   * - ``copy_rxp_valid``, ``copy_rxp_beat``, ``rxp_copy_ready``
     - out, out, in
     - spill writes and fill reads to the internal input of rx_parse(E)
   * - ``rxp_copy_refuse_valid``, ``_tag``, ``_verdict``, ``_write``
     - in
     - refusal of an internal TLP
   * - ``copy_npt_valid``, ``copy_npt_desc``, ``npt_copy_ready``
     - out, out, in
     - enclave reads (descriptor fetch and spill source) to the inbound read path
   * - ``cpb_copy_valid``, ``cpb_copy_beat``, ``cpb_copy_desc``, ``copy_cpb_ready``
     - in, in, in, out
     - one completion per enclave read, from cpl_buf(inbound)
   * - ``cpb_copy_fill_valid``, ``cpb_copy_fill_beat``, ``cpb_copy_fill_desc``, ``copy_cpb_fill_ready``
     - in, in, in, out
     - fill completions from cpl_buf(outbound)
   * - ``seal_copy_outcome_valid``, ``_tag``, ``seal_copy_outcome``
     - in
     - outcome of every internal spill write in the outbound stage
   * - ``txo_copy_meta_valid``, ``_tag``, ``_flushed``
     - in
     - metadata write of a spill record sent or flushed by tx_order(H)
   * - ``copy_txo_valid``, ``copy_txo_beat``, ``copy_txo_desc``, ``txo_copy_ready``
     - out, out, out, in
     - fill writes and status writes to the internal posted input of tx_order(E)
   * - ``copy_svc_events``
     - out
     - ``record_spilled``, ``record_filled``, ``descriptor_failed`` pulses
   * - ``copy_svc_irq``, ``copy_svc_irq_vector``
     - out
     - interrupt pulse and the programmed vector

Descriptors in flight
---------------------

Descriptor index i sits in slot i mod 4, so the slots need no allocation. The descriptors from ``COPY_CONSUMER`` up to the fetch index are in flight, at most four. A fetch reads up to four descriptors in one enclave read, never past the ring end, the producer, a 256-byte line or the free slots. A fetch is issued as soon as a slot is free, so several fetches can be in flight. Each carries the slot of its first descriptor in its tag, and its completion fills consecutive slots from there in whatever order the fetches return. The intake checks each descriptor as its two beats arrive and keeps the fields that are read in parallel (a fill bit for the operation, interrupt flag, length, window page offset) in flops. The enclave address and the window offset go into two RAMs of four 64-bit words. The issue RAM holds the address that requests are made from (enclave address for spill, window offset for fill) and is read once per request. The path RAM holds the other address and is read once per completion header, by the spill path first.

The issue index walks the slots in ring order. A descriptor whose operation differs from the last one started waits until no slot has a record outstanding. Spill issues one 256-byte enclave read per record. Fill issues one sealed read per 4 KiB page of the window offset, clipped to the descriptor's end. A request is counted as issued when it is loaded into the request register. The register holds one spill read (toward the inbound read path) or one fill read (toward rx_parse(E)), never both, because a change of operation waits until every earlier request has ended. A descriptor fetch needs no copy of its own. The ring holds the fetch index, count and slot until the fetch is taken, so the fetch address (ring base and ring position) is formed from them while it waits. It is shown ahead of a spill read that is not yet shown, and its posted number is the one of the cycle before it is shown.

Tags
----

Every internal request carries ``{kind, slot, low}`` in its 8-bit tag. The kind is 0 for spill, 1 for fill and 2 for a descriptor fetch. Low is the record index mod 16 for spill and the window page index mod 16 for fill. Each slot keeps a 16-bit map of the low values in flight, and a request is issued only when its bit is clear. Because requests issue in order, every request in flight of a slot is then within the last 16 issued, so the record or page of a tag is found from the slot's issued count. A spill descriptor therefore has at most 16 records in flight and a fill descriptor at most 16 reads.

Completion paths
----------------

Both paths take a completion header in their head state whatever the buffer shows, so ``copy_cpb_ready`` and ``copy_cpb_fill_ready`` never depend on the buffer's valid. This is needed because the read paths offer an engine completion only while the engine's ready is set. The header fields that the path needs later (tag, record or offset within the descriptor, length) are kept, and the path RAM is read with the tag's slot. Data beats then pass straight from the buffer, whose output stage is registered, with the ready of the next path as the ready toward the buffer.

On the spill path, the rewritten header is formed from the RAM output in the lookup state and shown without a register. The RAM is held for the spill path meanwhile. The record offset (16 bits of record index above 8 zero bits) is added to the low 24 bits of the window offset, and its carry increments the bits above. Fill reads take turns with spill writes at TLP boundaries. Once a header or fill read is shown it stays shown until it is taken.

On the fill path, the enclave address plus the completion's offset within the descriptor is formed the same way in the lookup state and loaded into a 62-bit address register, from which the header and the write descriptor are built. A status write loads the same register with the status address, length 1 and tag 0, and its data beat carries the status word from a 32-bit register in lane 2 (DW 6 of the descriptor). If the spill path holds the RAM when a fill header arrives, the fill path waits in a read state.

Accounting
----------

A record ends when the metadata report of its spill write arrives, when the outbound stage reports a drop, when a refusal or a failed enclave read completion arrives, or when the fill write that holds its last byte enters tx_order(E) P (its sop handshake). A Completer Abort or refusal of a fill read ends the rest of that read. The reports, and the failed completions of both paths, are registered once and then applied to the four slots in one cycle. Only a refusal and a failed fill completion can end more than one record, so each slot adds those two counts to a small sum of the single-record sources. Each slot subtracts the records ended from its outstanding count, clears the tag bits of requests that have ended, and keeps the cause of the failure with the lowest record index.

.. list-table:: Failure causes
   :header-rows: 1

   * - Source
     - Cause
   * - refusal with ``WINDOW_MISS``, ``SEGMENT_MISS``, ``NOT_SEALED``, ``ACCESS_DENIED``
     - WINDOW, SEGMENT, PLAIN, ENABLE
   * - refusal with any other verdict, outcome ``OUTCOME_REFUSED``
     - MALFORMED
   * - outcome ``OUTCOME_NO_KEY`` or ``OUTCOME_DISCARDED``, ``OUTCOME_QUARANTINE``, ``OUTCOME_EXHAUSTED``, ``OUTCOME_LINK_DOWN``
     - NO_KEY, QUARANTINE, EXHAUSTED, LINK_DOWN
   * - metadata report with ``flushed`` set
     - LINK_DOWN
   * - enclave read completion CA with BCM set
     - TIMEOUT with the enclave link up, LINK_DOWN with it down
   * - enclave read completion UR, CA without BCM, or poisoned
     - CPL_ERROR
   * - fill completion with any status other than SC, or poisoned
     - ABORTED

Retire and stop
---------------

The head slot retires when it has started, has issued every record and has none outstanding. Its status write is handed to the fill path and the head is held until that write enters tx_order(E) P. Then ``COPY_CONSUMER`` advances, and in the next cycle the interrupt (descriptor flag and ``IRQ_ENABLE``) and the ``descriptor_failed`` event follow. Status writes wait for bus master enable and the enclave link.

Any failure, a failed descriptor fetch or a producer index beyond the ring size moves the engine to STOPPING. No new request is issued, and a request already in the request register still leaves. Each started descriptor retires in ring order once it has nothing outstanding. The first one with a cause of its own decides ``COPY_STATUS`` and the descriptors after it are written as CANCELLED, even one that has a failure of its own. The flag that marks this is cleared when the stop ends. A descriptor that was cut short without a failure of its own is also written as CANCELLED. When the head has not started and nothing is outstanding, the unstarted descriptors are dropped (the fetch index returns to ``COPY_CONSUMER``) and the engine moves to STOPPED and raises the interrupt if ``IRQ_ENABLE`` is set. If no retired descriptor had a cause of its own, the fetch or producer error gives the cause and index.

Enclave link down while anything is in flight stops the engine without status writes. Fill completions that arrive while the link is down are dropped and counted as ended. Once nothing is outstanding, every descriptor in flight is dropped and the engine stops with cause LINK_DOWN at ``COPY_CONSUMER``. An idle engine only stops fetching while the link is down.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Group
     - Bits
     - Held in
   * - enclave addresses and window offsets
     - 2 x 4 x 64
     - ``gva_ram_1r1w``, ``fakeregfile_32x46``
   * - request register (spill or fill read) with its posted number, and the fetch's posted number
     - about 100
     - flops
   * - spill path header fields (tag, record)
     - 24
     - flops
   * - fill path address, offset, length, tag and status word
     - about 120
     - flops
   * - slot progress (issued, outstanding, first failure, tags)
     - 4 x 61
     - flops
   * - slot fields (fill bit, flag, length, page offset, state)
     - 4 x 27
     - flops
   * - registered reports and failed completions
     - about 100
     - flops
   * - ring indices and the register settings
     - about 200
     - flops

Area
----

Synthesis of ``gva_copy`` alone (ASAP7, 1,876 ps) gave the figures below before and after the output registers were removed, the request registers were shared and the address adds were narrowed to the record offset. The engine's area budget of 3,500 cells, hooks included, is not met yet. The first-failure merge and the record arithmetic of the slots (about 4,600 cells when synthesized alone) are the largest remaining part.

.. list-table:: Synthesis of gva_copy
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Slack
   * - before
     - 10,455
     - 1,237
     - -4 ps
   * - after
     - 9,154
     - 927
     - 13 ps

.. list-table:: Largest flop groups
   :header-rows: 1

   * - Before
     - Bits
     - After
     - Bits
   * - ``u_spill.out_beat_q``
     - 131
     - ``u_slots.tags_q``
     - 64
   * - ``u_fill.out_beat_q``
     - 131
     - ``u_slots.issued_q``
     - 64
   * - ``u_issue.npt_desc_q``
     - 90
     - ``u_slots.fail_record_q``
     - 64
   * - ``u_fill.out_desc_q``
     - 82
     - ``u_ring.length_q``
     - 64
   * - ``u_issue.fill_header_q``
     - 73
     - ``u_issue.address_q``
     - 62
   * - ``u_slots.tags_q``
     - 64
     - ``u_fill.address_q``
     - 62
   * - ``u_slots.issued_q``
     - 64
     - ``u_regs.base_q``
     - 55
   * - ``u_slots.fail_record_q``
     - 64
     - ``u_slots.outstanding_q``
     - 36
   * - ``u_ring.length_q``
     - 64
     - ``u_slots.fill_abort_account_q``
     - 32
   * - ``u_ring.fetch_address_q``
     - 59
     - ``u_regs.copy_svc_rdata``
     - 32
   * - ``u_regs.base_q``
     - 55
     - ``u_slots.spill_account_q``
     - 25
   * - ``u_slots.outstanding_q``
     - 36
     - ``u_fill.offset_q``
     - 22

Verification
------------

``dv/unit/copy`` runs the engine against models of the paths: enclave memory behind the inbound read path answering each read after a random delay and out of order, rx_parse(E) with refusals, the outbound stage's outcomes and tx_order(H)'s metadata reports, the outbound read path splitting fill reads into completions of 256 or 128 bytes, and tx_order(E) P. Every ready toggles at random in the later tests. The tests cover spill, fill, alternating operations across the ring end, a refused spill write and fill read, a timeout, a poisoned completion, a missing key, a flushed metadata write, an aborted fill, a format error, enclave link down, and one fill descriptor of 20 reads of 4 KiB, more than a slot has fill tags, so that every tag is reused while completions of the earlier read with the same tag may still arrive. ``dv/sva/gva_copy_sva.sv`` checks the handshakes, TLP framing, request sizes, tag uniqueness, slot ranges, the single owner of the path RAM and the single read in the request register.

The rate tests run 2,000 records in 4 KiB descriptors with a round trip of 533 cycles (1 us) on both links, 32 read tags and 4 walker entries. Fill takes 22.1 cycles per record (49.4 Gb/s) against the goal of 24.3 (45 Gb/s). Spill takes 25.4 cycles per record against the goal of 24, so ``copy_rate_spill`` is a listed known issue. The descriptor fetch sits inside the loop of each slot: a slot is fetched only after it retires, and the fetch waits for a read tag behind the spill reads and then for a full round trip, while only four descriptors may be in flight.

At the top level, a spill completion can reach the engine with a one-cycle gap after one of its data beats, when a line write of the inbound completion buffer takes the bank that the next line is read from. The engine has no beat buffer, so it passes the gap on to rx_parse(E), which accepts a gap inside an engine TLP because the completion is already whole in the buffer.
