gva_keys
========

gva_keys holds the sealed path's keys and the per-context state that goes with them: two key
slots, the active-slot pointer, the epoch, the send and receive salts, the record counter, a
pending rollover, the grace deadline, the open-record flag and the hold count of each slot. It
answers the lookups of the outbound stage and of the two verifiers, serves the AES engine's
key reads, loads H and H squared for every new key, and owns the key registers of side E's
BAR0. The rules it implements are those of the interface specification, sections "Keys,
epochs and counters", "Key port" and "Sealed-path registers".

The unit has six modules and a package of internal types (``gva_keys_pkg``).

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gva_keys``
     - ports, the per-context flags in flops and the connections of the others
   * - ``gva_keys_lookup``
     - arbitration, the three-stage pipeline, the context tables, the H store and the result bus
   * - ``gva_keys_registers``
     - the register request, its decode, ``SEAL_GRACE``, ``SEAL_LIMIT`` and ``KEY_REFUSAL``
   * - ``gva_keys_grace``
     - the microsecond count, the grace deadlines and their sweep
   * - ``gva_keys_loader``
     - the key port, the key store, the key load and the zeroize sweep
   * - ``gva_keys_holds``
     - the slot hold counts

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``NUM_CONTEXTS``
     - 16
     - contexts, slots (twice as many), table depths and context index widths
   * - ``NUM_HOLD_BUFFERS``, ``RECORD_BYTES``
     - 16, 256
     - length of the post-reset wait of the key port, which covers the scrub of the hold buffers

The bridge passes its own values, and the formal harness builds the unit with 2 contexts, 2 hold
buffers and 64-byte records. Context fields of the port structs keep their 4 bits, and their upper
bits are zero at the smaller sizes. The zeroize mask ``keys_seal_zeroize`` has one bit per context. The register blocks of contexts at or above ``NUM_CONTEXTS``
read zero and ignore writes.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Contents
     - Macro
   * - key store
     - 32 keys, address {context, slot}
     - one ``fakeram7_64x256``
   * - H store
     - {H squared, H} per slot, plus one word that stays zero
     - one ``fakeram7_64x256``
   * - counter, epoch, send salt, receive salt, held counter half, equal salts
     - one table per field, 16 entries each
     - seven ``fakeregfile_32x46`` (two for the counter)
   * - grace deadline
     - 17 bits per context
     - one ``fakeregfile_32x46``
   * - holds taken, holds released by each verifier
     - one table per source, 16 entries of both slots' counts
     - three ``fakeregfile_32x46``
   * - copies of the two release tables
     - read only by hold queries
     - two ``fakeregfile_32x46``
   * - valid bits, active pointers, pending, open, grace running
     - reset flops, because they are read for every context at once or by several readers
     - none

The context tables are split by field so that a write touches only its own field and no stage
has to carry the whole context word for a read-modify-write. The epoch and equal-salts tables
are read when a step is accepted, and the other context tables are read in stage 1, so that
stage 2 takes the counter and the salts straight from the tables. The equal-salts table holds
one bit per context that records whether the two salts are equal. It is set by the post-reset
scrub and rewritten on every salt write. A salt write is a register step, which runs alone in
the pipeline, so no step reads the table in the cycle it is written and no forwarding is
needed. The counter and epoch tables are read-modify-write, and their interlock is described
under Lookups.

Ports
-----

The port list is that of the shell and the bridge, and the types are in ``gva_seal_pkg``. The
three lookup clients share one result bus, ``keys_seal_result``, and each client has its own
``result_valid``, at most one of which is high in a cycle. Every lookup ready depends on that
client's valid in the same cycle.

Lookups
-------

A lookup, a rollover or a register access enters a three-stage pipeline, at most one per
cycle. Register accesses go first, then rollovers that are due, then the lookup clients in
round-robin order. A lookup is accepted in cycle t (the context tables are read), the slot is
chosen and the H store read in t + 1, and the result is valid in t + 2, so the latency is 2
cycles when nothing else waits.

.. list-table::
   :header-rows: 1

   * - Lookup
     - Slot
     - Status other than ``LOOKUP_OK``
     - Side effect on ``LOOKUP_OK``
   * - ``LOOKUP_ALLOCATE``
     - active slot, after a due rollover
     - ``NO_KEY`` (slot invalid or salts equal), ``EXHAUSTED`` (counter at or above the limit)
     - counter + 1, record open (unless ``engine`` is set)
   * - ``LOOKUP_SLOT``
     - the requested slot
     - ``NO_KEY`` (slot invalid)
     - none
   * - ``LOOKUP_RECEIVE``, ``LOOKUP_READ``
     - active slot for the current epoch, the other slot for the previous epoch in grace
     - ``BAD_EPOCH``, then ``NO_KEY``
     - hold on the slot

``RECEIVE`` returns the receive salt and ``READ`` the send salt. ``h`` and ``h_squared`` are
zero unless the slot was valid and the epoch and salts were accepted, because such a lookup
reads the zero word of the H store. ``EXHAUSTED`` still carries the slot's H.

An allocation with ``engine`` set is a copy-engine spill record, which opens no record of the
context. It neither sets the open-record flag nor waits for it.

Stage 2 compares the counter with the limit and writes the incremented counter back. A
lookup, rollover or register access is held back while an allocation or a rollover of the same
context is in stage 1 or 2, so back-to-back allocations of one context are taken every third
cycle and always see the counter just written. A register access waits
until the pipeline is empty, and nothing enters behind it until it has been answered.

Rollover
--------

A write of 1 to ``CTX_CONTROL[0]`` sets the context's pending flag when the other slot is valid. The
rollover is due when the flag is set, no enclave record of the context is open, the outbound
stage is not making keystream requests for the context (``out_keys_issue_busy`` with
``out_keys_issue_context``) and the other slot is still valid. A due rollover enters the pipeline
as a step of its own, or is made by an allocation of the context that reaches stage 1 first. Either
way stage 2 flips the active pointer, writes the incremented epoch and starts grace.

The open-record flag is set by an enclave allocation in stage 2 and cleared by
``out_keys_record_done``, which the outbound stage sends in the cycle after it hands over a
record's last piece or abandons the record. The requests of that piece can still be running then,
under the old slot. For this reason an allocation of a context with a pending rollover is not
accepted while those requests run, because it would take the old slot and epoch. Once they have
ended the rollover goes first, and the allocation then takes the new slot. The context of those requests is compared with
the rollover that the arbiter would take, with the context in stage 1 and with the outbound
allocation, so a rollover that waits for them also holds back due rollovers of other contexts, for
at most the requests of one piece. A zeroize clears the flag, and wins over an allocation of the
same cycle, which only a link-down zeroize can meet.

Key port and key load
---------------------

The key port is ready for one cycle at a time. When valid is seen, the loader stops new
lookups and waits until the pipeline is empty, then raises ``keys_kmgr_ready`` together with
``keys_aes_hold``, so the engine cannot read the key store in the transfer cycle. A key write
is checked against the refusal rules in that cycle. An accepted write clears the slot's valid
bit and is written to the key store at once, and a refused one is logged in ``KEY_REFUSAL`` and
pulses ``key_refused``.

The key store and the H store share one write bus: the key in the transfer cycle, {H squared, H}
while the load waits for the engine, and zeros in the sweep. No cycle writes the two stores with
different data, so one AND-OR per bit replaces two masked buses.

The loader then requests E(K, 0) on the engine's key-load port. The engine's read for that
request returns ``slot_valid`` high, although the slot is still invalid. H arrives 16 cycles
after the grant. H squared is formed by a fixed XOR network in the same cycle, because squaring
is linear over GF(2), and {H squared, H} is written to the H store while the valid bit is set.
Lookups are held off for the last cycles before the response so that the H store is free for
this write.

Zeroize
-------

A zeroize transfer clears both valid bits of the context in the transfer cycle, cancels a
pending rollover, ends grace and clears the open-record flag. ``keys_seal_zeroize[c]`` is high
for the next cycle, the first in which the valid bits read zero. The sweep then writes zeros to
both key words and both H words, one slot per cycle, under hold and with the pipeline empty.
Counters, epochs, salts and hold counts are kept.

A falling ``enclave_link_up`` is registered twice and then clears every valid bit and pulses
all 16 zeroize bits in the same cycle. The sweep covers all 32 slots and the zero word. A key
load in progress is abandoned. If its request is still waiting for the engine, it is left up
until the engine takes it and its response is ignored.

After reset the same sweep runs over both stores and zeroes the context tables. The key port
stays not ready for the first 96 cycles after reset. The wait scales with the hold buffers'
size, 96 x ``NUM_HOLD_BUFFERS`` x ``RECORD_BYTES`` / 4,096 cycles, which is 3 cycles at the formal
sizes.

Hold counts
-----------

A slot's hold count is the number of holds taken less the number released by each verifier,
modulo 64. Each of the three sources has its own table, so at most one write reaches a table
in a cycle. A take reads its table in stage 1 and writes it in stage 2, and a release reads
its table in the cycle it arrives and writes it in the next. A read does not see a write of the
same cycle, so the count of the slot written in the previous cycle is taken from a register
instead.

A query returns both counts of one context a cycle after its address. It reads the take table
while stage 1 is empty and the copies of the release tables, and then applies the write of the
previous cycle and the update in progress, so the counts include every event up to the
previous cycle. A register access queries in the cycle it is accepted, and the key port queries
the written context in every cycle, which the refusal check uses in the transfer cycle. Hold
counts are zeroed on the post-reset sweep together with the context tables.

Grace sweep
-----------

A 17-bit count of microsecond ticks runs from reset. A rollover writes the deadline, the count
plus G + 1, into the context's word of the deadline table and sets the context's grace-running
flag, where G is ``SEAL_GRACE``. The extra tick makes sure that at least G whole microseconds
pass, because the rollover can fall just before a tick. The count is one bit wider than
``SEAL_GRACE``, so the sign of the count less the deadline tells whether the deadline has
passed for any G.

A pointer visits one context per cycle and reads its deadline. In the next cycle the sweep
clears the context's flag when the flag is set and the deadline has passed. It skips the step
when the context was rolled over or zeroized in the read cycle, because the read then returned
the old deadline, and a skipped context is checked again on the next pass. A rollover or
zeroize in the check cycle wins over the sweep's clear. A zeroize clears the flag at once. The
sweep visits every context once in 16 cycles, so grace ends no earlier than G microseconds and
no later than G + 1 microseconds plus 17 cycles after the rollover. A change of ``SEAL_GRACE``
applies to the next rollover.

Lookups, the refusal check and ``CTX_KEY_STATUS`` read the grace-running flags, which stay in
flops.

Registers
---------

gva_keys answers every request in 0x640 to 0x69F and in 0x2000 to 0x27FF exactly once, reads
and writes alike, two cycles after it enters the pipeline. Offsets without a register read
zero and ignore writes, and so do the context blocks from 0x2400 up. Byte enables apply per
byte, including the counter restore, where the bytes of ``CTX_COUNTER_HI`` that are not
enabled are taken from the current counter. ``KEY_REFUSAL`` is cleared by a write with bit 31
and byte enable 3 set. ``CTX_CONTROL[0]`` sets the rollover pending only when the other slot is
valid.

A key write to the standby slot also cancels a pending rollover of that context, so an old
request does not take effect when a new key arrives later.

Timing
------

.. list-table::
   :header-rows: 1

   * - Figure
     - Bound
     - Measured
   * - lookup, acceptance to result
     - 8 cycles
     - 2 cycles
   * - key load, transfer to valid bit set
     - 200 cycles
     - 18 cycles (19 with the engine's worst grant)
   * - zeroize of one context, transfer to the next transfer
     - 16 cycles
     - 5 cycles
   * - link-down zeroize, link falling to the next transfer
     - 80 cycles
     - 37 cycles
   * - key port not ready after reset
     - 96 cycles
     - 98 cycles

Verification
------------

The unit testbench ``tb_gva_keys`` drives gva_keys with the real ``gva_aes_ctr``, whose
direction ports carry random traffic masked by ``keys_aes_hold`` as in the bridge. It checks
H against ``dv/tests/cases/gcm_records.hex`` and H squared against its own bit-serial GF(2^128)
multiplier. It covers reset, registers and byte enables, allocation, back-to-back allocation
beside verifier lookups, counter restore and the limit (one below, at and above it, across the
32-bit boundary), receive and read lookups and their holds, rollover with grace of 5, 40 and
300 microseconds against the bound above, the three refusal reasons, single and link-down
zeroize, a link-down during a load, and random lookups from all three clients.

The grace sweep is tested with the microsecond tick stopped. A grace of 0 microseconds is
expired by one extra tick half a pass before the sweep reads the context, and the context is
then rolled over, or zeroized, at every offset from -3 to +3 cycles around that read. The new
grace must still run two passes later, a zeroize must end it, and the grace of the context read
just before must run on. Three clients then look up the previous epoch in every cycle while a
grace ends. Each lookup is answered from the old slot until the first refusal, none passes
after it, and the first refusal is accepted within 20 cycles of the extra tick. A salt write followed at once
by an allocation of the same context checks the equal-salts table back to back. A rollover
requested behind an open record is checked to wait while the record's last requests run, the
allocation of the next record is held for those 12 cycles and then gets the new slot and epoch,
and engine allocations are checked to open no record and not to hold a rollover back. The testbench
ends with ``N passed, M failed``.

The bound checker ``gva_keys_sva`` asserts stable lookup, key-port and key-load requests, one
result within 8 cycles for each lookup, allocations below the limit and increasing per context
(the checker keeps ``SEAL_LIMIT`` itself from the register writes it sees answered),
counter writes that only raise the counter, holds released only when taken, one register
response per request, a quiet key port in reset, and no engine read in a key-store write. It
counts holds on its own from the verifier results and the releases, and checks the refusal
check's hold against that count on every key write. It also asserts one result on the shared
bus at a time, exactly two cycles after its lookup, no step on a context whose counter or epoch
is being written, no step in the cycle of an equal-salts write, and no rollover decided while the outbound stage
makes requests of the context (``a_roll_after_issue``). It keeps its own
microsecond count and deadlines, and asserts that grace starts only with a rollover, ends only
by a zeroize or after its deadline, and ends within 17 cycles of the deadline.

Run it with ``make test ONLY=keys``. The counter rules are also proven on the unit at the formal
sizes (see the formal notes, section "Record counters").

Area
----

``make synth`` synthesizes the unit alone (the gva_keys entry of ``tools/synth.sh``) to 4,003
cells, 465 of them flip-flops, with 2 ps of slack, against 5,498 cells and 548 flip-flops before
the shared result bus, the grace sweep and the split, and a plan budget of 3,500, which is not
met. 136 of the cells are buffers on the constant fields of the key-load request, which vanish
in the whole design. The single result bus removed the two extra copies of the result, which
took 774 buffers (914 before, 140 after). In the whole design, where those buffers never
existed, the gva_bridge entry of ``make synth`` went from 140,189 to 140,033 cells. The
macros are two ``fakeram7_64x256`` and thirteen ``fakeregfile_32x46``.

These figures were measured before the rollover waited for the outbound requests, and ``make
synth`` was not run after that change. A generic structural count of the unit (yosys without
technology mapping, the RAMs left abstract) went from 14,006 to 14,082 cells with it, two of them
flip-flops (the engine flag in stages 1 and 2).

The largest flip-flop groups before and after:

.. list-table::
   :header-rows: 1

   * - Register
     - Before
     - After
     - Note
   * - ``grace_count_q``
     - 80
     - 0
     - grace down-counters, replaced by the deadline table and the sweep
   * - ``grace_mask_q``, ``grace_load_q``, ``microseconds_q``
     - 29
     - 17
     - a plain microsecond count
   * - grace running, sweep pointer and check
     - 0
     - 25
     - ``u_grace``
   * - ``salts_equal_q``
     - 16
     - 0
     - moved into the equal-salts table
   * - ``request_q``
     - 49
     - 49
     - register request, clock gated
   * - ``stage1_operand_q``, ``stage2_operand_q``
     - 32 each
     - 32 each
     - lookup epoch, register data
   * - ``slot_valid_q``
     - 32
     - 32
     - read for every slot at once
   * - ``limit_low_q``, ``limit_high_q``
     - 32 each
     - 32 each
     - ``SEAL_LIMIT``, clock gated
   * - ``u_holds.written_count_q``
     - 18
     - 18
     - counts of the last write of each hold table
   * - ``u_loader.zeroize_pulse_q``, ``record_open_q``, ``pending_q``, ``grace_us_q``, ``active_q``
     - 16 each
     - 16 each
     - per-context flags read in parallel, and ``SEAL_GRACE``
