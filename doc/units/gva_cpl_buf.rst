Completion buffer (gva_cpl_buf)
===============================

The completion buffer stores the data of the outstanding sub-requests of one direction and builds the completions to the requester. It holds 32 slots of 256 bytes, one per tag index, and writes one 16-byte line and reads one line per cycle. You find one instance in each read path, beside the read tracker, and ``gva_read_dir`` joins the two with the port list of the read path.

Storage
-------

Slot ``t`` holds bytes whose address bits 7:0 give their place, so line ``l`` of a slot is the 16-byte line at address bits 7:4 equal to ``l``, and a beat of a completion is written without moving its lanes. The 8 KiB are split into two banks of one ``fakeram_256x128`` macro each, behind ``gva_ram_sp``. Bank 0 holds the even lines and bank 1 the odd lines, at address ``{slot, line[3:1]}``.

A write always goes ahead. A read waits for a cycle when the write of that cycle uses its bank. Consecutive lines alternate banks on both sides and a completion header always separates two completions on the receive stream, so a read waits at most one cycle in a row.

Building completions
--------------------

The tracker hands over one job at a time. A data job names a slot and a byte range inside the slot. A status job names only a status and the next unsent byte of the read.

.. list-table:: Completion fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - status
     - SC for data, UR or CA for a status job
   * - byte count
     - end byte of the read minus the first byte of this completion (4,096 is sent as 0)
   * - lower address
     - address bits 6:0 of the first byte of this completion
   * - length
     - DWs from the first to the last byte of the range, zero for a status job
   * - requester ID, tag, TC, attributes
     - those of the original read
   * - EP
     - set when a poisoned completion of the completer delivered data in the same 128-byte half of the slot
   * - stamp
     - the stamp chosen by the tracker

A data piece is the part of one sub-request that fits the requester side's max payload size. With a max payload size of 256 bytes or more, each sub-request leaves as one completion. With 128 bytes, a sub-request that spans the middle of its 256-byte block leaves as two completions, split at that middle. Every piece therefore ends on a 64-byte boundary or at the end of the read, and the pieces of one read leave in address order because the tracker offers only the head piece of each read. A read whose data is ready is never held behind another read, since every read's head piece takes part in the rotation.

The issue stage sends a header token and then reads one line per cycle, in every cycle in which the output is empty or being taken. The output stage is the output of the completion (``cpb_txo_*``). It registers the header descriptor, from which the raw header is rebuilt, or it shows the line read in the cycle before straight from the bank's read register with the DW lanes outside the completion cleared. The fields of the line (bank, first and last lane, sealed) are kept apart from the header. While the output stalls, no line is read, and a write to the bank leaves its read register unchanged, so the beat holds without a copy. A new job is taken in the cycle that reads the last line of the previous one, so completions leave back to back. The job, its original-request fields, the header descriptor and the line fields load on gated clocks.

Copy engine output
------------------

Completions of copy engine reads leave on ``cpb_copy_valid``, ``cpb_copy_beat`` and ``cpb_copy_desc`` with ``copy_cpb_ready``, and all others on the requester output. The owner bit comes with the original-request fields of each job, and the output stage keeps it with the beat, so both outputs share the issue and output stages and leave in job order. The beat and header fields are those of the requester output, with ``hdr.bcm`` set only on a bridge-made Completer Abort of an engine read.

The tracker offers an engine job only while the copy engine can take a header, so an engine that is stalled from the start holds only its own completions. Note that an engine that lowers ready in the middle of a completion holds the output stage, and the completions behind it, until it takes the rest. The buffer holds no copy of a beat, and the slot's lines stay readable for the whole completion, so a second read port or a beat buffer would be needed to let host completions pass in that case.

Slot reuse
----------

A tag is freed as soon as its last piece is selected, before its lines are read. To keep the next occupant from overwriting lines still to be read, the buffer stalls a write whose slot and line fall inside the unread range of the job being read or of the job waiting to be taken. The tracker then holds the line and stops taking completions. The stall ends when the read passes that line, and the read never waits for a stalled write, so the two cannot block each other. Only lines written by the current occupant are read, because a piece is offered only after all of its lines have been written.

Sealed slots
------------

With ``SEALED_READS`` set, the buffer reads the keystream of a job marked ``sealed`` in the same cycle as each of its lines (``cpb_rd_keystream_read``, address ``{slot, line}``). The verifier returns the keystream in the next cycle and holds it while no read is made, as the bank read register does. The output stage XORs it with the line before it clears the lanes outside the completion. ``cpb_npt_read_valid`` and ``cpb_npt_read_slot`` tell the tracker which slot is being read, so that no sealed record starts on it. The slot number is ``$clog2(NUM_TAGS)`` bits wide, and the line and slot fields of the tracker's structures keep their product widths.

A job marked ``held`` is the first piece of a sealed record whose tag check is still running. The buffer takes it as any job, puts its header into the output stage with valid held low, and reads its first line into the bank read register behind the header. ``npt_cpb_release`` lets the header leave. As the header leaves, the keystream of the prepared line is read, and the line follows the header in the next cycle with no gap. The keystream is read only then, because the verifier completes the keystream of a record by its verdict and not before, so before the pass the buffer holds ciphertext only and no plaintext of the record exists in any register. ``npt_cpb_discard`` drops the job: the hidden header and the job are cleared, and the bank read register keeps ciphertext that the next read overwrites. From the pass to the first data beat on E TX takes four cycles: the release is registered, the header is granted by ``tx_order`` in the next cycle, and header and line follow through its issue and output stages.

Throughput
----------

With a 1 us completion round trip (request taken to the last completion beat) and 4 KiB reads, the unit testbench measures 63.5 Gb/s of payload. A slot is busy for the round trip plus about six cycles, and the output carries 256 data bytes in 17 beats. A prepared piece holds the output until its verdict, which the tracker allows only when no other piece is ready.
