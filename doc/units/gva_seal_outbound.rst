gva_seal_outbound
=================

gva_seal_outbound is the posted stage between rx_parse on side E and tx_order on side H. It passes
plain writes and markers unchanged, and it encrypts writes to sealed segments with AES-256-GCM as
they stream, followed by each record's 32-byte metadata write. Every TLP leaves in arrival order.
The stage owns no cipher. It drives the outbound client of ``gva_aes_ctr`` and ``gva_ghash`` and
asks ``gva_keys`` for a record's slot, epoch, counter, salt and hash key.

The stage is split into three modules. The top module takes beats, checks the shape of each
sealed TLP on arrival and keeps a small flag set per queued TLP. ``gva_seal_outbound_decide``
applies the precedence table, holds the record table and issues the keystream requests.
``gva_seal_outbound_emit`` buffers the payload and keystream, forms ciphertext, feeds GHASH and
sends TLPs, markers and metadata writes. It uses ``gva_seal_outbound_queue`` for its beat and
keystream buffers and ``gva_seal_outbound_events`` for the event pulses and the error log. Shared
types are in ``gva_seal_outbound_pkg``.

Queues
------

Up to 16 TLPs and 64 beats wait in the stage. A TLP takes an entry when its sop beat arrives, and
the entry is freed when its last beat (or its metadata write) has left. Four pointers walk the
entries in order: arrival, decision, start of output, and free.

.. list-table:: Storage
   :header-rows: 1

   * - Contents
     - Shape
     - Written
     - Read
   * - payload beats with sop, eop and nullify
     - 64 x 131, register file
     - on arrival
     - by the output stage, one beat ahead
   * - descriptors
     - 16 x 181, register file
     - on arrival
     - when the TLP starts to leave
   * - shape check and record index
     - 16 x 39, register file
     - on arrival
     - by the decision
   * - decision, epoch and counter
     - 16 x 102, register file
     - by the decision
     - when the TLP starts to leave
   * - hash key (H and H squared) of each sealed TLP
     - 16 x 256, register file
     - when the TLP is handed to the request issuer
     - when the TLP starts to leave
   * - record table (record index, epoch, counter, hash key), one row per context and one for
       the engine record
     - 17 x 384, register file
     - with each allocation
     - by the decision, once per TLP, and again after an allocation
   * - keystream fields of each context's open record and of the engine record (slot, counter,
       salt)
     - 17 x 97, register file
     - with each allocation
     - when a piece is handed to the request issuer
   * - header beat of each entry, for the error log
     - 16 x 128, register file
     - on arrival
     - while the entry's header beat is at the head of the output
   * - partial GHASH of paused records
     - 16 x 128, register file
     - two cycles after a ``pause`` block
     - when a resumed piece starts
   * - keystream blocks with their slot-valid bit
     - 32 x 129, register file
     - by the AES response
     - by the output stage, one block ahead
   * - open bit of each context
     - 16 x 1, flops
     - by the decision
     - by the decision
   * - next 64-byte offset of each context
     - 16 x 3, register file
     - when a piece is handed to the request issuer
     - with the shape check of the next sealed TLP
   * - context and record number of each entry
     - 16 x 8, flops, the context clock gated per entry
     - the context on arrival, the number in the cycle after
     - by the kill check of every entry, and when a piece fails on output
   * - record number of each context's latest record start
     - 16 x 4, register file
     - in the cycle after a record start arrives
     - when a sealed TLP arrives
   * - record number of each context's open record
     - 16 x 4, register file
     - when a piece is handed to the request issuer
     - every cycle, for the context of the output stage's entry
   * - engine flag of each entry
     - 16 x 1, flops
     - on arrival
     - by the decision and the kill check

A sealed TLP is one with ``sealed`` set, verdict ``VERDICT_SEALED`` and window ``WIN_LUT``. Every
other TLP passes through the same queues without a decision, so a plain TLP that arrives at an
empty stage leaves two cycles later.

Decision
--------

The decision takes one sealed TLP at a time, in arrival order, and follows the precedence table
of the interface specification. It reads the entry's shape check and the context's row of the
record table in one cycle and decides in the next. A record start first abandons the open record
of the context and then sends ``LOOKUP_ALLOCATE``. The answer is written to the record table and
read back, so that a new record and a continuation reach the request issuer the same way. A
continuation uses the slot, salt and counter from the table and needs no lookup. The request
issuer reads the slot, salt and counter from their own register file as a piece is handed over,
and the read data stays on the file's output until the next piece, whose hand-over waits for the
last request of this one.

``out_keys_record_done`` pulses with the context in the cycle after the decision ends an enclave
record: when it hands over the record's final TLP, when it abandons the open record (poison,
quarantine or a new record), and when the output stage fails a piece of the open record. A
failure that meets one of the other two is reported a cycle later. The report therefore reaches
the key store before the next allocation of the context is taken, which is what lets a pending
rollover take effect at that record boundary. A record abandoned by zeroize gets no pulse,
because the key store cleared the context itself, and an engine record is never reported.

While the request issuer still has requests of a piece to make, ``out_keys_issue_busy`` is high
with the piece's context in ``out_keys_issue_context``. The key store holds a pending rollover of
that context, and any allocation of it, until the last request has been taken, so a record's
final requests are never made under a slot that has stopped being active.

The request issuer works one TLP behind the decision, so the next record's lookup overlaps the
current record's requests. For a TLP covering data blocks ``i`` to ``j`` it requests
``counter_block(salt, counter, i + 2)`` up to ``j + 2``. For the TLP that completes its record it
then requests J0. E(K,J0) therefore comes back right behind the record's last keystream block and
is used for the length block at once, so it is never stored. A request is made only while the
keystream buffer has a free place for its response, counting requests in flight.

Output
------

The output stage works on one entry at a time. It reads the entry's descriptor, decision, hash key
and partial GHASH in the cycle it starts the entry, and the RAM output registers hold them for the
whole entry. A sealed TLP leaves as follows:

#. The header beat leaves unchanged, with ``last`` cleared on the TLP that completes its record.
   A new record sends its AAD block to GHASH with ``first`` in the same cycle.
#. Each payload beat leaves as the plaintext XOR the keystream block, and the same ciphertext
   goes to GHASH. A beat advances once both sides have taken it, so TX backpressure and GHASH
   arbitration do not block each other.
#. The last block of a piece that does not complete the record carries ``pause``, unless the next
   entry has already been decided as this record's next piece. In that case the hash chain stays
   open and the next piece continues it without a restore. A piece whose chain was paused resumes
   with ``first`` and ``resume`` and the saved state. A resumed TLP waits three cycles after a
   pause, so that the save is in the register file before it is read.
#. After a completing TLP the length block goes to GHASH with E(K,J0) while the metadata header
   leaves. The counter and epoch beat follows, and the tag beat leaves in the cycle the engine
   shows the tag, or from a holding register if TX is stalled then.

The metadata write goes to ``(metadata_base & ~(2^m - 1)) | ((32 i) & (2^m - 1))`` for record
``i`` and ``m`` equal to ``metadata_size_log2``, with length 8 DW, byte enables 0xF and the TC and
attributes of the data TLP. Its sop beat carries no header bytes, because tx_order builds every
header from the descriptor.

.. list-table:: Posted numbers on the output
   :header-rows: 1

   * - TLP
     - ``pnum``
     - ``last``
   * - plain TLP, marker, or sealed TLP that leaves a record open
     - its own
     - 1
   * - sealed TLP that completes its record
     - its own
     - 0
   * - metadata write of that record
     - the data TLP's
     - 1
   * - dropped TLP (sent as a marker)
     - its own
     - 1
   * - marker after a completing TLP that was nullified
     - the data TLP's
     - 1

Drops and zeroize
-----------------

A dropped sealed TLP leaves as a single-beat marker with its number, and its payload is
discarded. The stage pulses the event in ``seal_svc_events`` (``SEALED_DROP``, ``POISON_DROP`` or
``ZEROIZE_DISCARD``), logs the header beat in ``seal_svc_error``, reports ``CTX_EVENT_DROP`` with
the context on ``out_ctx_event`` and, for rows 3 to 5, pulses ``quarantined_drop``,
``no_key_drop`` or ``exhausted_drop``. All of these are registered and appear one cycle after the
marker leaves.

A pulse of ``keys_seal_zeroize[c]`` clears the open record of context ``c`` and marks every
queued sealed TLP of ``c`` as killed. A killed TLP whose header has not yet been offered on TX
leaves as a marker and counts as ``ZEROIZE_DISCARD``. Its keystream blocks, if already requested,
are read and thrown away. A killed TLP that has started to leave has zeros in place of the
remaining payload and ends with ``nullify``. A keystream block with ``slot_valid`` low does the
same, and also abandons the context's record as a zeroize would. A nullified TLP counts as
``ZEROIZE_DISCARD`` and is logged. When it was the completing TLP of its record, a marker with its
number follows instead of the metadata write. A completing TLP whose last beat left intact is
followed by its metadata write even if the zeroize comes during the metadata.

rx_parse ends a TLP whose payload is shorter or longer than its length field with ``nullify`` on
its eop beat, and counts it as ``MALFORMED``. The output stage counts the payload beats of every
sealed TLP against its length field, so that the keystream stays in step. Beats past the length
leave as zeros, and keystream blocks left over after an early eop are read and thrown away. The
TLP ends with ``nullify``, a marker follows when it was the completing TLP, and the stage counts
no event of its own. When such a TLP, or a keystream block with ``slot_valid`` low, belongs to a
piece that leaves its record open, its record is abandoned and the queued sealed TLPs of that
record are killed as by a zeroize. Later records of the context are decided and sealed as usual.

To tell the records apart, each sealed TLP gets a 4-bit record number. The number of a context
advances with every TLP at record offset 0 that passes the shape check, so a later record always
has a different number while both are queued. A failed piece kills the queued entries of its
context with its own number, and the decision drops its open record only when that record has the
same number. A later record that the decision has already opened therefore stays open.

The record numbers of the contexts are kept in a register file that is read as a sealed TLP
arrives. The entry takes its number in the next cycle, and the new count of a record start is
written in that cycle too. A record start of one beat can be followed at once by a TLP of the
same context, whose read then misses the write, so the written number is forwarded to it. In the
cycle that the number is on its way, the kill check of that entry compares the number being
written. The file is cleared in the 16 cycles after reset, and the stage takes no beat before.

The decision keeps a copy of the open record numbers that is read every cycle at the context of
the output stage's entry. A failed piece is reported one cycle after that entry's last read, so
the number is ready with the failure. When the decision hands over a piece of the same context in
the read cycle, the number it writes is forwarded. The next offset of a context is read with the
shape check, which the decision never makes in a hand-over cycle, so no forwarding is needed
there.

The logged header of a drop is read from the header file while the entry's header beat is at the
head of the output. The file's output holds it until the next entry reaches its header beat,
which is after the cycle that reports the drop.

The per-entry contexts and record numbers stay in flops because a zeroize or a failed piece
compares every entry in the same cycle. The tag holding register stays in flops because the tag
can leave in the cycle that the engine shows it.

Engine records
--------------

The copy engine's spill writes reach the stage through rx_parse(E) with ``internal`` set and the
engine tag in ``hdr.tag``. Each one must be one whole sealed record, because the stage seals it as
a record of its own and never as a piece. An engine TLP that is not a whole record in a sealed
segment is dropped with a marker, so that its plaintext never leaves.

An engine record is sealed beside the context's open record, which it neither reads, closes nor
replaces. You can therefore merge engine records of context ``c`` between the pieces of an
enclave record of ``c``, and the enclave record continues after them. The decision allocates a
counter for the engine record as for any record start, with ``engine`` set in the lookup so that
the key store opens no record for it, but writes the answer to the engine row of
the record table and of the keystream field file (row ``NUM_CONTEXTS``) instead of the context's
row. The record is read back from that row and handed over like any other. It does not abandon
the open record, write the next offset or the open record number, or count a record start in the
record numbers. A failed piece of the enclave record kills the rest of that record only, never an
engine record. The lookup of the next engine record waits until the request issuer has sent J0 of
the previous one, so only one engine record is allocated ahead of its requests.

The engine record leaves as ciphertext with ``last`` cleared, followed by its metadata write,
whose descriptor keeps ``internal`` and the engine tag and has ``last`` set. When it sits between
two pieces of an open record, the first piece pauses its hash and the next resumes it, as for
pieces of different contexts.

A drop of an engine TLP pulses no event, logs no header and reports no context event. The stage
reports exactly one outcome per engine TLP instead, in arrival order, one cycle after the TLP's
entry has left.

.. list-table:: Engine outcome
   :header-rows: 1

   * - ``seal_copy_outcome``
     - Cause
   * - ``OUTCOME_SEALED``
     - the metadata write was handed to tx_order(H)
   * - ``OUTCOME_NO_KEY``
     - the allocation found no key
   * - ``OUTCOME_QUARANTINE``
     - the context was quarantined
   * - ``OUTCOME_EXHAUSTED``
     - the counter reached the exhaustion limit
   * - ``OUTCOME_DISCARDED``
     - zeroize of the context, or a keystream block with ``slot_valid`` low, while the record was
       queued or leaving (a started record ends with ``nullify``)
   * - ``OUTCOME_REFUSED``
     - poisoned, not one whole record in a sealed segment, or ended with ``nullify`` by rx_parse

``OUTCOME_LINK_DOWN`` is never reported here, because the stage has no link input. A metadata
write that is flushed or dropped by a host link drop is reported by tx_order(H) instead.

.. list-table:: Engine ports of gva_seal and gva_seal_outbound
   :header-rows: 1

   * - Port
     - Direction
     - Type
   * - ``seal_copy_outcome_valid``
     - output
     - ``logic``, one-cycle pulse
   * - ``seal_copy_outcome_tag``
     - output
     - ``logic [7:0]``
   * - ``seal_copy_outcome``
     - output
     - ``gva_copy_pkg::copy_outcome_e``

Parameters
----------

The stage, its decision and its output stage take ``NUM_CONTEXTS`` and ``RECORD_BYTES``, with the
product values as defaults, and gva_seal passes them down. ``NUM_CONTEXTS`` sets the record table
depth, the per-context fields and masks, and the context index width. Ports that cross to other
units keep their product widths, and the context bits above the index are zero at smaller sizes.
``RECORD_BYTES`` sets the number of 64-byte chunks in a record, which decides the last piece of a
record, and the length block of the hash. The address bits above the record's chunks belong to
the record index, so a piece must lie in one record. ``RECORD_BYTES`` must be a power of two from
64 to 256, or elaboration stops with an error. At the formal sizes (2 contexts, 64-byte records)
every record is one piece of four blocks. The record table and the saved hash states keep their
register-file macros at every size, and the RAM wrapper pads the shorter address.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - plain TLP, first beat in to first beat out, empty stage
     - 2 cycles
   * - back-to-back 256-byte plain writes
     - 544 beats in 544 cycles
   * - one-TLP records, engines alone (2,000 records)
     - 20.01 cycles per record
   * - four-TLP records of 64 bytes, engines alone (2,000 records)
     - 23.01 cycles per record
   * - one-TLP records, engines shared with a busy inbound side (500 records)
     - 37.05 cycles per record
   * - four-TLP records, engines shared (500 records)
     - 37.05 cycles per record
   * - engine records, engines alone (2,000 records)
     - 21.5 cycles per record

A one-TLP record is 20 beats on TX, and a four-TLP record 23, so the stage sends without an idle
beat when the engines serve it alone. Shared, GHASH limits the record to its 18 blocks at one
block every other cycle. The worst paths run from the entry pointer through the entry flags to
the TX descriptor, and from ``ghash_out_tag_valid`` through the tag bypass and the end of the
entry to the start of the next. Moving fields into register files added no cycle to any of these
figures, as ``top_sealed_perf``, ``top_sealed_in_perf`` and ``top_perf`` show (``make test``).

Area
----

The stage is synthesized as part of gva_seal by ``make synth``. The table lists its largest
flip-flop groups in the gva_seal netlist before and after the per-context and per-entry fields
moved into register files.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits before
     - Bits after
     - Now
   * - ``u_emit.u_events.header_q`` (logged header)
     - 128
     - 0
     - per-entry header file
   * - ``u_emit.tag_q`` (tag holding register)
     - 128
     - 128
     - unchanged
   * - ``u_decide.issue_counter_q``, ``issue_salt_q``
     - 64, 32
     - 0
     - keystream field file, read at hand-over
   * - ``u_decide.gen_context.number_r``, ``chunk_r``
     - 64, 48
     - 0
     - open number file and next offset file
   * - ``gen_entry.number_r``, ``gen_entry.context_r``
     - 64, 64
     - 64, 64
     - the number loads in the cycle after arrival
   * - ``context_number_q``
     - 64
     - 0
     - record number file
   * - ``u_emit.abandon``
     - 16
     - 1
     - failure reported with its context
   * - ``entry_kill_q``, ``entry_chain_q``, ``entry_candidate_q``, ``u_decide.open_q``
     - 16 each
     - 16 each
     - unchanged
   * - all flip-flops of the stage
     - 876
     - 484
     - total

With these changes and the stale flag of the anti-replay read-back, gva_seal went from 21,226
cells (3,610 flip-flops, -5 ps of slack) to 20,252 cells (3,153 flip-flops, 0 ps), as measured by
``make synth``. The stage alone went from 4,443 to 3,694 cells, measured with::

   bash tools/synth.sh build/synth "gva_seal_outbound rtl/np_track/gva_read_pkg.sv rtl/aes/gva_aes_ctr.f rtl/ghash/gva_ghash.f rtl/seal/gva_seal.f"

The plan's budget of 16,000 cells for the whole of gva_seal is not met.

Verification
------------

The unit testbench ``tb_gva_seal_outbound`` connects the stage to the real ``gva_aes_ctr`` and
``gva_ghash`` and models the key store and its lookups. Records come from the AES-GCM vectors in
``dv/tests/cases/gcm_records.hex``. The record index, context and epoch are taken from each
vector's AAD, and the key model answers each allocation with the vector's key, salt, counter and
H, so every ciphertext beat and tag is compared with the vector. A reference record table in the
testbench applies the precedence table to predict each TLP's outcome, and the event counts are
compared at the end of every test. The testbench also compares the header of every error log
with the header beat that entered with the dropped TLP. It takes ``+seed=N`` and ``+vectors=FILE``, prints each test
and the measured figures, ends with ``tb_gva_seal_outbound: N passed, M failed``, and exits
non-zero on a failure, an assertion or the watchdog.

The testbench takes ``NUM_CONTEXTS`` and ``RECORD_BYTES`` as parameters with the product values as
defaults. It computes each record's tag from the vector's H and E(K, J0), over the record's blocks
and its own length block, and at the product sizes stops if that tag differs from the vector's.
``tb_gva_seal_outbound_formal`` runs it at the formal sizes (test ``seal_out_formal``). There a
vector record keeps its first four blocks and takes its context modulo the number of contexts,
the ``drops`` test covers the rows that need no open record with whole-record pieces, the second
half of ``malformed`` (a failed piece that leaves its record open) is left out because a record of
fewer than three chunks has no such piece, and the throughput limits, which are the
specification's for 256-byte records, are printed and not checked. At the formal sizes the
testbench measured 8.0 cycles per record alone and 13.1 with the engines shared
(``make test ONLY=seal_out_formal``).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``plain``
     - two-cycle latency, no idle beat between 256-byte writes, random writes and markers with
       gaps and backpressure
   * - ``one_piece``, ``split``
     - records in one to four random pieces with plain TLPs between them
   * - ``interleave``
     - four records of different contexts interleaved TLP by TLP, with pause and resume
   * - ``drops``
     - each row of the precedence table, including rule breaks that keep a record open and row 8
       followed by the correct piece
   * - ``zeroize``
     - zeroize in the middle of a sealed TLP on TX, while another context keeps sealing
   * - ``malformed``
     - completing TLPs with a short or long payload and ``nullify`` from rx_parse, between
       correct records
   * - ``failed_then_next``
     - a piece that fails on output followed at once by a new record of its context, with a
       plain write of 0 to 31 data beats between them and key latencies of 1 to 4 cycles, so that
       the new record's hand-over meets the failure at every offset
   * - ``start_then_next``
     - a record start of the header beat alone followed in the next cycle by a new record of its
       context, whose record number comes from the start just written
   * - ``record_boundary``
     - a whole record in one to four pieces followed at once by the next record of its context,
       with no gap on RX and the key model at 2 cycles, so that the first record's report must
       come before the second one's allocation (also run alone as ``seal_out_boundary``)
   * - ``throughput_one``, ``throughput_four``
     - cycles per record with the engines alone, limit 24
   * - ``shared_one``, ``shared_four``
     - cycles per record with the inbound side of both engines always busy, limit 40
   * - ``engine_between``
     - engine records of the same context between every pair of pieces of an open four-piece
       record, some of them dropped for a missing key, exhaustion, poison or shape, with the open
       record sealed intact after them
   * - ``engine_outcomes``
     - one engine record for each outcome, with plain writes and markers around them, and a
       zeroize while an engine record is on TX, each outcome and tag compared and no event counted
   * - ``engine_throughput``
     - cycles per engine record with the engines alone, limit 24

The bound checker ``gva_seal_outbound_sva`` asserts quiet outputs in reset, stable TX, AES, GHASH
and lookup requests until taken, posted numbers in order on TX, a metadata write or marker with
the same number after every TLP with ``last`` clear, that two successive records of a context
never use the same counter, and that every AES request of a context uses a counter above the
highest one of the context's finished records. The last check follows the counters that the key
store hands out and is turned off, with a printed line, for a context whose allocations fall. That
happens only in this unit testbench, whose key model takes counters from fixed vectors, so the
check is fully active at the top level only.

For the register files the checker asserts that a failure names the context whose open record
number was read in the cycle before (``a_failure_read``), that the next offset is never read in
the cycle it is written (``a_piece_apart``), that the keystream fields are read only after their
write and after the last request of the piece before (``a_issue_apart``, ``a_issue_read_free``),
and that the header word of the entry in flight is never overwritten (``a_header_held``). It
counts the record starts of every context on its own and compares each entry's number with the
count (``a_number_count``). It also asserts that the end of an enclave record is reported no later
than the cycle in which the next enclave allocation of its context is taken
(``a_boundary_reported``), and the testbench's key model checks the same at every allocation. The
testbench also binds the checkers of both engines.

For engine records the checker keeps the tags of arriving engine TLPs and asserts one outcome for
each, in order and with the right tag, that an engine record never abandons the open record, and
that an engine record's data is followed by its own metadata write or a marker. The counter check
compares an engine record with every finished record of its context and an enclave record with
the enclave's own finished records only, because an engine record allocated after an open record
finishes before it.

The engine record first had a register of its own (epoch, slot, counter and salt on a gated
clock), with multiplexers in front of the verdict, the hash key and the keystream fields. It now
takes row ``NUM_CONTEXTS`` of the record table and of the keystream field file. Both files are
built from 64-row macros, so the extra row adds no macro. The largest flip-flop groups of the
stage in the gva_seal netlist are listed below, before and after the change.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits before
     - Bits after
   * - ``u_decide.engine_record``
     - 129
     - 0
   * - ``u_emit.tag_q``
     - 128
     - 128
   * - ``entry_kill_q``, ``entry_internal_q``, ``entry_chain_q``, ``entry_candidate_q``,
       ``u_decide.open_q``
     - 16 each
     - 16 each
   * - ``u_emit.outcome_tag_q``
     - 8
     - 8

gva_seal went from 19,697 cells (3,125 flip-flops, 8 ps of slack) to 18,016 cells (2,996
flip-flops, 16 ps), measured with::

   bash tools/synth.sh build/synth "gva_seal rtl/np_track/gva_read_pkg.sv rtl/aes/gva_aes_ctr.f rtl/ghash/gva_ghash.f rtl/seal/gva_seal.f"
