gva_seal_read
=============

The sealed-read verifier sits inside ``gva_seal`` and checks the records that the outbound read
tracker fetches for a sealed read. It copies each metadata group as the tracker writes it,
looks up the key of a record when the record's data read is issued, requests E(K,J0) and the
record's keystream blocks from the AES engine, hashes the ciphertext lines as they arrive, and
reports a pass or a fail per record. The completion buffer reads the keystream from the
verifier to decrypt the lines of a record that passed.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Role
   * - ``gva_seal_read``
     - per-tag record state, keystream buffer, results, hold releases, busy and events
   * - ``gva_seal_read_start``
     - metadata store, record start, key lookup and AES requests
   * - ``gva_seal_read_hash``
     - line queue, preparation queue, per-record words, GHASH client and tag check

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Product
     - Effect
   * - ``NUM_TAGS``
     - 32
     - per-tag state, register-file depths, keystream buffer rows
   * - ``NUM_CONTEXTS``
     - 16
     - width of the stored context of each tag
   * - ``RECORD_BYTES``
     - 256
     - lines per record, AES blocks per record (lines plus one), keystream buffer size and the
       length block

The port types keep their product widths at every size, apart from the zeroize and quarantine
masks, which have ``NUM_CONTEXTS`` bits. The upper bits of a tag or context field are zero when
the parameters are smaller, and the keystream address keeps the line in its low four bits and
the tag above them. A record smaller than a slot arrives at its own offset in the slot (lines 4
to 7 for the second 64-byte record of a block), so the last line of a record and the keystream
row are found from the line bits within the record.

Ports
-----

The port names and handshakes are those of the read tracker's contract. Every ready that the
verifier drives comes from a register, so it never depends on the valid of the same cycle.

.. list-table::
   :header-rows: 1

   * - Ports
     - Dir
     - Meaning
   * - ``npt_rd_record_*``, ``rd_npt_record_ready``
     - in, out
     - record start: tag, metadata slot, position in the group, context and record index
   * - ``npt_rd_line_*``, ``rd_npt_line_ready``
     - in, out
     - metadata and data lines as the tracker writes them into its completion store; a line stays offered until it is taken, also when its read ends, and the release of its tag comes after it
   * - ``rd_npt_result_*``, ``npt_rd_result_ready``
     - out, in
     - pass or fail of one record
   * - ``npt_rd_release_valid``, ``npt_rd_release_tag``
     - in
     - the tracker is done with the record of the tag: its piece was committed or its read ended
   * - ``rd_npt_busy``
     - out
     - one bit per tag; the tracker issues nothing on a busy tag
   * - ``cpb_rd_keystream_*``, ``rd_cpb_keystream_data``
     - in, out
     - keystream read of {tag, line}, data in the next cycle and held until the next read
   * - ``rd_keys_*``, ``keys_rd_*``
     - out, in
     - ``LOOKUP_READ`` and hold release
   * - ``rd_aes_*``, ``aes_rd_*``
     - out, in
     - AES requests, shared with the inbound stage by ``gva_seal``
   * - ``rd_ghash_*``, ``ghash_rd_*``
     - out, in
     - sealed-read client of ``gva_ghash``
   * - ``keys_seal_zeroize``, ``ctx_quarantined``
     - in
     - zeroize pulses and quarantine state per context
   * - ``rd_ctx_event``, ``ctx_rd_event_ready``, ``rd_svc_events``
     - out, in, out
     - tag failures and quarantine drops for ``gva_seal_ctx`` and side E's counters

Record start
------------

A metadata line is written into the metadata store at {slot, line} in the cycle it is shown.
The ready of the line port covers both kinds of line, so a full line queue holds metadata lines
back too. A record start is taken only while no lookup is open, the preparation queue of the
hash stage has room and no zeroize is waiting (see Results). The start stage then reads the
record's tag line and its counter and epoch line in the two cycles after the take, before the
tracker can give the metadata slot to another group. The record index and context are written
into the AAD words of the tag at the take, and the expected tag is written into the tag's
expected-tag word with the tag line. With the counter line, the counter goes into the AES job
ring at its free position and the epoch into the tag's epoch word. The counter line is read last,
so it stays on the metadata store's output until the next take, and the stage asks ``gva_keys``
for ``LOOKUP_READ`` with the record's context and the epoch from that output. A record start
therefore takes at least 5 cycles, well inside the line cycles of a record.

A good lookup takes a hold on the slot, writes H and H squared into the key words of the tag,
queues the record for the AES engine and queues its preparation for the hash. A failed lookup
(no key, equal salts, unknown epoch) makes the record fail at once. The AES stage takes queued
records in order and issues J0 (block counter 1) and then the keystream blocks with block
counters 2 to 17, one request per cycle that the engine grants. The request tag carries bit 6
and the read tag in the bits below it. The engine answers in request order, so a count of the
responses places each block. E(K,J0) goes to the tag's word in a register file, the keystream
blocks go to the keystream buffer in stream lane order, and a response without a valid slot
makes the record fail.

Hash
----

Data lines wait in a 16-entry queue. Their data, tags and last-line flags are kept in register
files. The tag and last-line flag of the head line are also held in flops. The line behind the
head is the output of the tag register file, which is read two entries ahead as the head leaves.
A line written into the entry right behind the head is copied into flops instead, because the
register file returns the old word for a read in the cycle of the write. The load stage picks
one block per cycle that the GHASH client takes, in this order:

#. the line at the head of the queue, when its record is ready for lines;
#. the next preparation block: the AAD block of a record, then its L·H block.

A line whose record has failed or was released is dropped from the queue. A line whose record
has not finished its preparation waits at the head, and the preparation blocks then take the
slot. The L·H block hashes the length block from zero, and its save goes to a word of its own.
A record takes lines once that save has landed. No per-tag flag records this. A record is ready
for lines when its lookup is no longer open and its tag is neither in the preparation queue nor
on an L·H block in the load stage or in the engine. A failed lookup makes the record dead in the
first cycle in which its lookup is no longer open.

A line is hashed with H squared and without a save when the next line in the queue, or the line
being written in the same cycle, is the next line of the same record. This is the engine's
lagged chain form, so the lines of one record go one per granted slot. Any other line is
marked ``pause``, hashed with H, and saved two cycles later into the tag's partial word. The
line before a record's last line is always saved, because the last line must find the chain in
sum form. A block of another record than the client's previous block is issued with ``first``
and ``resume``, and the record's partial word is read with it. A partial word whose save lands
after that read is read again before the block is offered, which costs up to two cycles when
the client switches back to a record it left on the block before.

The last line of a record ends the hash by itself. It waits at the head until E(K,J0) is in,
and is issued with ``last``, with H squared in place of H and with E(K,J0) xor L·H in place of
E(K,J0), which gives the same tag as a length block would, without the extra block. The AES
engine answers in request order and J0 is a record's first request, so E(K,J0) is in when the
record has no AES response outstanding or is the record whose responses are arriving, whose tag
the start stage keeps from its J0 to its last block.

Results
-------

A record passes only when all of these hold:

- the 128-bit tag matches;
- the lookup was good and every AES response had a valid slot;
- no zeroize of the record's context came between the record start and the result;
- every keystream block of the record is in the buffer;
- the context is not quarantined when the result is formed.

A failed lookup, an invalid slot and a zeroize make the record fail as soon as they are seen,
and the record's remaining lines are dropped. A tag check that passes waits until the record's
last keystream block is in. A result is formed from the check straight out of the GHASH engine
or from the per-tag outcome bits, and is held in one register until the tracker takes it.
Outcomes that find the register taken wait in the per-tag bits and leave one per cycle. A
failure counts ``TAG_FAIL`` on side E and sends ``CTX_EVENT_TAG_FAIL`` to ``gva_seal_ctx``. A
failure of a quarantined context counts ``SEALED_DROP`` and sends ``CTX_EVENT_DROP`` instead.
Events are counted when the tracker takes the result. The tracker takes a result only while the
record's read is open, and a fail ends the read, so a read counts one failure. Events wait in a
4-entry queue for a cycle in which neither the inbound stage nor the outbound stage reports an
event of the same kind.

Zeroized contexts wait in a 16-bit mask and are taken one per cycle, lowest first, and every
owed record whose context equals the one taken fails. While the mask is not empty, no record
start is taken, and a result formed for a record of a waiting context is a fail. A single
zeroize is taken in the cycle after its pulse, and the link-down zeroize of every context takes
16 cycles.

A release ends the record. A record released before its result was taken is abandoned. Its
result is withdrawn or never formed, its lines are dropped, and no event is counted. The key
hold is given back, one per cycle and from a register, when the result is taken or the record
is abandoned. A lookup that comes back good after the release gives its hold back at once.
Every lookup writes its outcome, context and slot into the hold word of the tag. A record that
settles with its lookup done, or whose lookup comes back after it settled, is marked for the
release pick, and the pick gives back a hold only when the word shows a good lookup.

A tag stays busy from its record start until its release, and after that until every AES
response and the lookup of the record have come back and its hold has been given back. A
released tag also stays busy until the line queue has drained past the point of its release and
every GHASH block loaded by then has left the engine, so that neither a line left in the queue
nor a block in flight is ever taken for the tag's next record. Releases are gathered in two
windows for this, and the newer window starts to drain when the older one has, so a tag waits at
most for two passes of the queue. Each window keeps whether the queue has reached its mark,
because the newer mark can be passed while the older window still waits for its blocks. A
preparation is not covered by the windows. A release marks the queued preparations of its tag,
which are then dropped at the head of the preparation queue, and a lookup that comes back for a
released record queues none.

Inbound engine share
--------------------

``gva_seal`` gives the inbound direction's AES port to the verifier and the inbound stage block
by block, the verifier first, and ``gva_ghash`` does the same with the inbound GHASH slot. An
inbound request that the engine has refused keeps the port until it is taken, so that the request
on the port never changes while it waits, and a verifier request that arrives meanwhile waits
behind it. A
client asks for a slot only with a block that is ready to go, so a record whose next line is
still on the link holds neither engine, and closed inbound records behind it are verified in the
slots it leaves. Note that a record's J0 and keystream requests go out back to back once its
lookup is done, so an inbound J0 request that arrives meanwhile waits up to 17 cycles, and the
inbound stage starts no hash until its J0 request has gone.

The verifier goes first, so sealed reads could take every inbound slot. While the inbound
stage's verify queue holds a closed record, ``gva_seal`` raises ``sea_npt_verify_waiting``, and
the read tracker then issues new sealed data reads at no more than half of the inbound
direction's hash rate, which leaves inbound verify at least half of the slots.

.. list-table::
   :header-rows: 1

   * - Port of ``gva_seal``
     - Dir
     - Meaning
   * - ``sea_npt_verify_waiting``
     - out
     - ``inbound_verify_waiting`` of ``gva_seal_inbound``, high while a closed record waits for
       verify, for the outbound read tracker

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Words
     - Macro
   * - metadata store
     - 64 x 128 bits ({slot, line})
     - 2 ``fakeregfile_64x64``
   * - keystream buffer
     - 512 x 128 bits ({tag, line})
     - 8 banks of 128 words, each two ``fakeregfile_64x64`` in the RAM wrapper
   * - AAD words (record index, context)
     - 32 x 36 bits
     - 1 ``fakeregfile_32x46``
   * - expected-tag words
     - 32 x 128 bits
     - 3 ``fakeregfile_32x46``
   * - epoch words
     - 32 x 32 bits
     - 1 ``fakeregfile_32x46``
   * - key words (H, H squared)
     - 32 x 256 bits
     - 6 ``fakeregfile_32x46``
   * - E(K,J0), partial GHASH, L·H
     - 32 x 128 bits each
     - 3 ``fakeregfile_32x46`` each
   * - AES job ring (tag, context, slot, salt) and its counters
     - 32 x 42 bits and 32 x 64 bits
     - 1 and 2 ``fakeregfile_32x46``
   * - hold words (lookup outcome, context, key slot), read by the hold release
     - 32 x 6 bits
     - 1 ``fakeregfile_32x46``
   * - line queue data
     - 16 x 128 bits
     - 3 ``fakeregfile_32x46``
   * - line queue tags and last-line flags
     - 16 x 6 bits
     - 1 ``fakeregfile_32x46``
   * - failure events (quarantine drop, context)
     - 4 x 5 bits
     - 1 ``fakeregfile_32x46``

Flops hold only what is needed in parallel or in the same cycle: the per-tag control bits, the
context of each tag for the zeroize check, the waiting zeroize mask, the head line of the queue
and the copy of the line behind it, the preparation queue and the release windows. The record
fields that stay put for a whole lookup sit behind a clock gate.

The largest flop groups of the verifier (``u_read``) in the netlist of ``gva_seal``, before and
after the per-tag and per-entry banks that are read once per cycle were moved into register
files or derived from other state:

.. list-table::
   :header-rows: 1

   * - Register
     - Flops before
     - Flops after
   * - ``context_q``
     - 128
     - 128
   * - ``u_hash.queue_tag_q``, ``u_hash.queue_last_q``
     - 96
     - 12 (``u_hash.head_q``, ``u_hash.next_copy_q``, line word register file)
   * - ``u_hash.older_mask_q``, ``u_hash.newer_mask_q``
     - 64
     - 64
   * - ``live_q``, ``owed_q``, ``release_due_q``, ``checked_q``, ``failed_q``, ``aes_pending_q``
     - 192
     - 192
   * - ``held_q``
     - 32
     - 0 (outcome bit in the hold register file)
   * - ``ekj0_ready_q``
     - 32
     - 0 (``u_start.response_open_tag_q``, 5)
   * - ``u_hash.hashing_q``
     - 32
     - 0
   * - ``u_start.lookup_epoch_q``
     - 32
     - 0 (metadata store output, epoch register file)
   * - ``u_hash.prep_tag_q``
     - 20
     - 20
   * - ``u_events.entries``
     - 20
     - 0 (register-file FIFO)
   * - ``zeroize_pending_q``
     - 0
     - 16
   * - ``u_hash.engine_context_q``
     - 0
     - 8
   * - all of ``u_read``
     - 778
     - 588

The GHASH clients' largest groups are their accumulators, ``acc_q`` with 256 flops in each of
``g_client[0]``, ``g_client[1]`` and ``g_client[2]``, then ``result_tag_q``, ``ekj0_s1`` and
``expected_s1`` with 128 each and the three 127-bit product registers. They are unchanged,
because ``gva_ghash`` is built and linted alone from its own file list, which does not carry the
clock-gate wrapper.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - last data line taken to result valid, lines back to back, outbound GHASH client idle
     - 6 cycles
   * - the same with the outbound client busy on every other slot
     - 20 cycles
   * - last data line to result, 64-byte completions (a header cycle before every 4 lines), idle
       and busy
     - 6 and 17 cycles
   * - lines of one record hashed per granted slot
     - 1
   * - AES requests per record
     - 17, one per granted cycle
   * - cells (ASAP7 RVT, slow corner), without the register files
     - 4,402, of which 588 are flip-flops, with 349 ps to spare at 1,876 ps

The latency figures are printed by the unit testbench (``make test ONLY=seal_read``) and hold
when the record's E(K,J0) and keystream are in when its last line arrives. With the outbound
client busy the verifier gets every other GHASH slot, so 16 lines that arrive back to back are
hashed over 32 cycles and the last one about 16 cycles after it arrives. That is the rate the
engine gives, and only the line queue and load stage (2 cycles) and the engine and result
registers (3 cycles) add to it. Presenting the engine's result on the port in the cycle it
arrives would save one more cycle, but it puts the tag compare and the outcome bits in one path
with the tracker's logic, so the result stays registered.

The top-level figure, from the record's last completion beat on H RX to its first plaintext
beat on E TX, is printed by ``make test ONLY=top_sealed_read_perf``: 14 cycles alone and 25
with the outbound direction sealing at full rate, against 32. That test splits completions at
64 bytes, so the verifier's share is the 6 and 17 cycles of the third row, and the other 8
cycles are spent between H RX and the line port and between the result and E TX.

While inbound records verify, a completion leaves only after every host posted write that
entered before it has been released or dropped, and an inbound record is neither until it has
been verified. Signal traces of ``top_sealed_read_inbound_perf`` show the same path as above in
every read: the last line reaches the line port 4 cycles after the last completion beat, the tag
result follows 5 cycles later, and the prepared completion is offered to the E TX queue 2 cycles
after that. The rest is the wait for the earlier inbound records, which the test measures apart
(see the test plan).

The cell count comes from synthesis of the three modules at 1,876 ps::

   bash tools/synth.sh build/synth "gva_seal_read rtl/np_track/gva_read_pkg.sv rtl/aes/gva_aes_ctr.f rtl/ghash/gva_ghash.f rtl/seal/gva_seal.f"

The same command measured 5,639 cells and 778 flip-flops before the banks above were moved,
so the verifier is 1,237 cells smaller. The flop counts of the table come from the netlist of
``gva_seal``. With ``make synth``, ``gva_seal`` measures 20,080 cells and 3,420 flip-flops with
0 ps to spare, against 21,226 cells and 3,610 flip-flops, 5 ps short of the clock, before the
move and a plan budget of 16,000. The whole design measures 138,195 cells with ``make synth``,
against 140,189 before.

Verification
------------

The testbench ``tb_gva_seal_read`` connects ``gva_seal`` to ``gva_keys``, ``gva_aes_ctr`` and
``gva_ghash`` and plays the read tracker. It seals every record with the project's AES-GCM model,
which first checks itself against the record vector file, and checks each result, each keystream
line read through the completion-buffer port, the side-E events, ``CTX_TAG_FAIL_COUNT``,
``CTX_DROP_COUNT``, ``QUARANTINE_STATUS`` and ``CTX_HOLDS``. Its tests cover records interleaved
line by line across tags with random gaps and back-pressure on lines and results, lines that
arrive ahead of the keystream, forged tags and data, a wrong epoch, a context without a key, a
rollover with records of the previous and the current epoch open on both slots, a zeroize in
mid-record, quarantine, records released with the lookup and the AES requests in flight, the
hold count while a record waits, a tag taken again right after its release, key lookups of the
outbound client on the shared result bus, and the latency. Three tests exercise the hash order:
``outbound_load`` runs twelve records interleaved line by line with the outbound client on every
other GHASH slot and half of the AES engine, ``switch`` makes four records take turns line by
line so that every block saves and restores, and ``late_fail`` fails a record by a forged last
line and another by a zeroize after its last line has arrived. Three tests exercise the line
queue's register files and the release windows. ``queue_words`` sends the lines of one record
back to back while the outbound client holds every other GHASH slot, checks that more than three
lines waited, so that the line behind the head came from the register file, and checks that only
the line before the last is saved. It then runs records whose lines switch tag in consecutive cycles and switch
back, with and without gaps. ``release_mid`` releases records in the middle of their lines, half
of them just after their last line sent has gone to the engine, and takes the tag again as soon
as it is free. ``zeroize_all`` takes the enclave link down with records of three contexts in
mid-record, so that every context is zeroized in one pulse, and checks that all three fail and
that records pass once the keys are loaded again. The testbench sends no inbound record, so it
checks that ``sea_npt_verify_waiting`` stays low throughout, and the read tracker's throttle is
not exercised here. It takes ``+seed=N`` and ``+test=NAME``.

The bound checker ``gva_seal_read_sva`` asserts handshake stability, one lookup at a time and
no record start while one is open, at most one result per record start, no record start on a
busy tag, busy while a record is open or has AES responses or a lookup outstanding, and no pass
before every AES response of the record has come back. It follows the lookup's tag from the
record starts it sees, not from the design. It also asserts that no result passes when a zeroize
of the record's context came after the record start and before the cycle in which the result was
formed, because a zeroize in that cycle or in the cycle of the start is a race either way.

Inside the hash stage, the checker keeps its own copy of the line queue's tags and last-line
flags and asserts that the head line and the line behind it match it. It asserts that a data line
goes to the engine only after the L·H save of its record, a last line only after the record's
E(K,J0) has been written, and that every L·H block is saved two cycles after it is issued. These
follow the two per-tag flags that the hash stage no longer keeps. It asserts that a tag is busy
while a line queued before its release, a preparation that its release has not marked, or a
block in the load stage or the engine belongs to it, and that no record starts while zeroized
contexts wait to be taken.
