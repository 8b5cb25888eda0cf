gva_seal_read
=============

The sealed-read verifier sits inside ``gva_seal`` and checks the records that the outbound read
tracker fetches for a sealed read. It copies each metadata group as the tracker writes it,
looks up the key of a record when the record's data read is issued, requests E(K,J0) and the
record's 16 keystream blocks from the AES engine, hashes the ciphertext lines as they arrive,
and reports a pass or a fail per record. The completion buffer reads the keystream from the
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
     - line queue, per-record words, GHASH client and tag check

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
     - metadata and data lines as the tracker writes them into its completion store
   * - ``rd_npt_result_*``, ``npt_rd_result_ready``
     - out, in
     - pass or fail of one record
   * - ``npt_rd_release_valid``, ``npt_rd_release_tag``
     - in
     - the tag has left its waiting state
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
back too. A record start is taken only while no lookup is open. The start stage then reads the
counter and epoch line of the record's position and its tag line in the two cycles after the
take, before the tracker can give the metadata slot to another group, and writes the expected
tag and the AAD fields (record index, context, epoch) into the record words of the tag. It then
asks ``gva_keys`` for ``LOOKUP_READ`` with the record's context and epoch. A record start
therefore takes at least 5 cycles, well inside the 16 line cycles of a record.

A good lookup takes a hold on the slot, writes H and H squared into the key words of the tag and
queues the record for the AES engine. A failed lookup (no key, equal salts, unknown epoch) makes
the record fail at once. The AES stage takes queued records in order and issues J0 (block
counter 1) and then the keystream blocks with block counters 2 to 17, one request per cycle
that the engine grants. The request tag carries bit 6 and the read tag in bits 4 to 0. The
engine answers in request order, so a count of the responses places each block. E(K,J0) goes to
the tag's word in a register file, the keystream blocks go to the keystream buffer in stream lane
order, and a response without a valid slot marks the record as failed.

Hash
----

Data lines wait in a 16-entry queue. Their tags and line numbers are kept in flops and their
data in a register file. The load stage picks one block per cycle that the GHASH client takes,
in this order: a length block, an AAD block, the L·H block of a record, then the line at the
head of the queue. A line whose record has failed or was released is dropped from the queue.
A line whose record has not reached its AAD block yet waits at the head.

Every block is hashed with H and marked ``pause``, so the client saves the partial GHASH two
cycles later into the tag's partial word. When a block belongs to another record than the
client's previous block, it is issued with ``first`` and ``resume``, and the record's partial
word is read with it. A partial word whose save lands after that read is read again before the
block is offered.

The L·H block hashes the length block from zero once per record, right after the AAD block,
and its save goes to a word of its own. The last line of a record then ends the hash by itself
when its keystream is complete. It is issued with ``last``, with H squared in place of H and
with E(K,J0) xor L·H in place of E(K,J0), which gives the same tag as a length block would, two
cycles sooner. When the last line is taken before the record's keystream is complete, it is
hashed like the other lines and a length block follows once the keystream is in.

Results
-------

The tag check of a record passes only when all of these hold:

- the 128-bit tag matches;
- the lookup was good and every AES response had a valid slot;
- no zeroize of the record's context came between the record start and the check;
- the context is not quarantined when the result is formed.

A result is formed from the check straight out of the GHASH engine, or from a failed lookup, and
is held in one register until the tracker takes it. Checks that find the register taken wait in
per-tag bits and leave one per cycle. A failure counts ``TAG_FAIL`` on side E and sends
``CTX_EVENT_TAG_FAIL`` to ``gva_seal_ctx``. A failure of a quarantined context counts
``SEALED_DROP`` and sends ``CTX_EVENT_DROP`` instead. Events are counted when the tracker takes
the result, and they wait in a 4-entry queue for a cycle in which neither the inbound stage nor
the outbound stage reports an event of the same kind.

A release ends the record. A record released before its result was taken is abandoned. Its
result is withdrawn or never formed, its lines are dropped, and no event is counted. The key
hold is given back, one per cycle and from a register, when the result is taken or the record
is abandoned. A lookup that comes back good after the release gives its hold back at once.

A tag stays busy from its record start until its release, and after that until every AES
response, every GHASH block and the lookup of the record have come back and its hold has been
given back.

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
     - 8 ``fakeregfile_128x64``, 4 rows of 2
   * - record words (expected tag, AAD fields)
     - 32 x 196 bits
     - 5 ``fakeregfile_32x46``
   * - key words (H, H squared)
     - 32 x 256 bits
     - 6 ``fakeregfile_32x46``
   * - E(K,J0), partial GHASH, L·H
     - 32 x 128 bits each
     - 3 ``fakeregfile_32x46`` each
   * - AES job ring (tag, context, slot, salt, counter)
     - 32 x 106 bits
     - 3 ``fakeregfile_32x46``
   * - line queue data
     - 16 x 128 bits
     - 3 ``fakeregfile_32x46``

Flops hold only what is needed in parallel: the per-tag control bits, the context and slot of
each tag for the zeroize check and the hold release, and the tags and line numbers of the line
queue.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - last data line to result, lines back to back, outbound GHASH client idle or busy
     - 20 cycles
   * - last data line to result, 64-byte completions (a header cycle before every 4 lines)
     - 17 cycles
   * - lines of one record hashed, per cycle
     - 0.5
   * - AES requests per record
     - 17, one per granted cycle
   * - cells (ASAP7 RVT, slow corner), without the register files
     - 7,191, of which 1,090 are flip-flops

The latency figures are printed by the unit testbench and assume that the record's keystream is
complete when its last line arrives, as it is when the host takes longer than about 40 cycles to
answer the data read. Lines of one record that arrive faster than one every two cycles queue up,
so the back-to-back figure is set by the hash rate. The cell count comes from synthesis of the
three modules at 1,876 ps.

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
mid-record, quarantine, records released with the lookup and the AES requests in
flight, the hold count while a record waits, a tag taken again right after its release, key
lookups of the outbound client on the shared result bus, and the latency. It takes ``+seed=N`` and
``+test=NAME``. The bound checker ``gva_seal_read_sva`` asserts handshake stability, one lookup
at a time, at most one result per record start, no record start on a busy tag, and busy while a
record is open or has AES responses or a lookup outstanding.
