gva_seal_inbound
================

gva_seal_inbound is the inbound record stage of the sealed path. It holds the data and metadata
pieces of host records in 16 hold buffers of 256 bytes, verifies each closed record with the
bridge's AES and GHASH engines, checks its counter against the context's anti-replay window and
releases the plaintext to tx_order(E) as one 256-byte posted write. Plain TLPs and markers pass
through it, and every output leaves in posted-number order.

The stage is split into six modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gva_seal_inbound``
     - the two buffer banks and their port arbitration, the field register files, the AES
       direction shared by J0 and keystream, and the event outputs
   * - ``gva_seal_inbound_intake``
     - input register, piece rules, matching and allocation, buffer and field writes, tickets,
       drop events and the first-error log
   * - ``gva_seal_inbound_table``
     - per-buffer state in flops, the hold timeout, zeroize and link-down drops, and the scrub
       engine with the post-reset scrub
   * - ``gva_seal_inbound_verify``
     - the verify queue, key lookup and J0, the GHASH feed, and the tag and anti-replay result
   * - ``gva_seal_replay``
     - anti-replay windows of the 16 contexts in a register file, the post-reset sweep, mark
       restore and read-back
   * - ``gva_seal_inbound_release``
     - the ticket queue, keystream requests and store, and the output engine

Shared types are in ``gva_seal_inbound_pkg``.

The stage and its modules take the parameters ``NUM_CONTEXTS``, ``NUM_HOLD_BUFFERS`` and
``RECORD_BYTES``, with the product values as defaults, and gva_seal passes them down. Every array
and index follows them: the buffer index and mask, the words of a record, the bank depth and
address, the quarter bits, the record address, the keystream store and the anti-replay register
file. Ports that cross to other units keep their product widths (a context is four bits), and the
bits above the index are zero at smaller sizes. ``NUM_HOLD_BUFFERS`` must be a power of two of at
least 2, and ``RECORD_BYTES`` a power of two from 64 to 256, or elaboration stops with an error.
At the formal sizes (2 contexts, 2 hold buffers, 64-byte records) a record is one quarter of two
words, and each bank holds one word of each buffer. The banks and register files keep their
macros at every size, and the RAM wrappers pad the shorter addresses.

Hold buffers
------------

The buffers live in two ``fakeram7_64x256`` macros of 64 words of 256 bits. Word ``w`` (two
beats) of buffer ``b`` is in bank ``w[0]`` at address ``{b, w[2:1]}``, so the eight words of a
buffer alternate between the banks. At other sizes the address is ``{b, w >> 1}`` and the bank
depth is the number of buffers times half the words of a record. A data piece writes one word every two beats. Each bank
grants one access per cycle in this order: piece write, release read, verify read, scrub write.

Each buffer has a state in flops (free, open, closed, scrubbing), its context, its 32-bit record
index, four quarter bits, a metadata bit, a two-bit age, a scrub reason and a doomed bit. The
counter and epoch (96 bits), the tag (128 bits) and the record address above bit 7 (56 bits) of
each buffer are kept in three ``fakeregfile_64x64`` register files.

A buffer is zero whenever it is free. After reset the table writes zero to all 64 words of both
banks, which takes 64 cycles, and the stage raises ``seal_rxp_ready`` only after that scrub.
Every record that ends, whatever the outcome, sends its buffer to the scrub engine, which writes
its eight words of zero and then frees it.

Intake
------

A TLP is classified at sop. A marker or a TLP whose verdict is neither ``VERDICT_SEALED`` nor
``VERDICT_METADATA`` is plain and passes unchanged. It waits while any ticket is queued, so it
never overtakes a release or marker of an earlier TLP.

A sealed piece is checked in this order:

#. A poisoned piece is dropped as ``POISON_DROP``, and the open buffer of its first record is
   abandoned and scrubbed.
#. A piece that breaks the rules of the interface specification, a piece of a quarantined
   context, and a piece without payload are dropped as ``SEALED_DROP``.
#. A data piece is matched by context and record index against the open buffers. A miss
   allocates the lowest free buffer. When no buffer is free the stage stalls if any buffer is
   closed or scrubbing, and otherwise drops the piece as ``HOLD_FULL_DROP``.

A metadata piece carries up to 16 records of 32 bytes. Each 32-byte unit is matched and allocated
on its own, at the beat with the counter and epoch, and its fields are written at the beat with
the tag. When a unit needs a buffer while all 16 are open, the rest of the piece is dropped as
``HOLD_FULL_DROP``.

A data piece sets its quarter bits at eop, and a piece that ends with ``nullify`` clears them
instead. A record whose four quarters and metadata are in is closed. It enters the verify queue
and gets a release ticket with the posted number of the piece that closed it.

Posted order
------------

Output order is kept by a 32-entry ticket queue. Every sealed piece retires its number with
exactly one ticket that carries ``last``:

* a piece that closes no record gets a marker ticket at eop;
* a record closed by a piece gets a release ticket, with ``last`` set when it closes at eop;
* a metadata piece whose last unit closes nothing ends with a marker ticket after the release
  tickets of its earlier units.

The head ticket owns the output until its marker, its release or its drop marker has left.

Verify
------

Records are verified in close order by a three-stage pipeline:

#. Prepare: read the counter and epoch, look up the key (``LOOKUP_RECEIVE``), and request
   E(K,J0) with ``counter_block(salt, counter, 1)``.
#. Hash: send the AAD block with ``first``, the 16 ciphertext blocks read from the buffer, and
   ``LENGTH_BLOCK`` with ``last``, E(K,J0) and the tag from the metadata.
#. Result: take ``{tag, match}`` two cycles after the last block, then run the anti-replay check.

The verify queue raises ``inbound_verify_waiting`` while it holds a closed record whose prepare
step has not started. The output comes from registers.

The hash stage reads the first word of a record from the buffer bank in the cycle it takes the
record, and each later word while one of its two word entries is free. The two halves of every
word are written to two register files of two entries each, and each file's output holds the
next block of its half, so a GHASH stall holds no block in flops. An entry is free again once its
upper half has been read out.

Prepare works on the next record while hash runs, so lookup and J0 are hidden. The J0 responses
queue in a two-entry FIFO, because at most two records have issued J0 ahead of the hash.
A record fails its tag when GHASH does not match, when the lookup status is not ``LOOKUP_OK``,
or when the J0 response has ``slot_valid`` low. Only a lookup with status ``LOOKUP_OK`` takes a
slot hold, and it is released with ``inb_keys_release`` when the record leaves the output.

Anti-replay
-----------

Each context has a 64-bit mark and a 64-bit window in which bit ``k`` stands for ``mark - k``.
The marks and windows of all contexts are kept in a ``fakeregfile_64x64`` register file of
``NUM_CONTEXTS`` entries (two macro columns), and one seen bit per context stays in a reset flop.
A check or a restore runs through three stages:

#. Read: the operation is chosen and the context's entry is read.
#. Decide: subtract the low 32 bits and compare the high 32 bits of the value and the mark, and
   pick the window bit of the value.
#. Write: classify, shift or merge the window and write the entry back. A check returns its
   result in this cycle.

.. list-table::
   :header-rows: 1

   * - Value against the mark
     - Check
     - Restore
   * - nothing seen yet, or above the mark
     - accept, the value becomes the mark and the window shifts
     - the value becomes the mark and the whole window is set
   * - equal to the mark
     - replay
     - the whole window is set
   * - 1 to 63 below, bit clear
     - accept and set the bit
     - the bits of the value and of every counter below it are set
   * - 1 to 63 below, bit set, or 64 or more below
     - replay
     - the same, or no change when 64 or more below

Stage 3 writes from the register file output that stage 2 read. No operation therefore enters
while stage 2 is busy, and an operation of the context in stage 3 holds back the next one of the
same context for one more cycle. That next operation reads the entry at the end of its first
stage, after the write has landed, so it needs no bypass. Operations of different contexts can
enter every other cycle, and operations of one context every third cycle. A check enters at
most once per record, about every 20 cycles.

A restore on ``ctx_inb_mark_valid`` enters in its own cycle when it can, and otherwise waits in a
one-entry hold for at most two cycles. A held restore enters ahead of a waiting check, and a new
restore may arrive in the cycle in which the held one enters. The register block sends restores
at least three cycles apart, and ``gva_seal_replay_sva`` asserts that no restore is lost. At the
ports of this unit, a restore that arrives no later than the cycle in which the check of a record
is first offered is applied before that check, and a later one after it.

After reset the replay unit writes zero to every entry, one per cycle, for ``NUM_CONTEXTS``
cycles. Checks and restores wait until the sweep has ended. The sweep is over long before the
hold buffers have been scrubbed, so no record can reach the check during it.

``inb_ctx_read_mark`` comes from a second register file that holds only the marks. It is written
with every entry and read every cycle at ``ctx_inb_read_context``, so the mark follows the context
one cycle later. A write that lands at the same edge as that read is missed by it, and
``inb_ctx_read_fresh`` is low in the cycle that the missed read is shown. Entries are written at
least two cycles apart, and the sweep writes each context once, so the next read is fresh. The
context block waits for a fresh read. ``inb_ctx_read_seen`` follows the context in the same
cycle.

A value just above the mark can lie across a carry of the low half (its high half one above the
mark's and the low subtraction borrowing). Stage 2 compares the high halves for one above and
one below as well as for equal and greater, so the window shifts correctly on both sides of the
carry.

Release
-------

An accepted record whose context has not been zeroized is committed when the keystream issuer
takes it. The issuer requests the 16 blocks ``counter_block(salt, counter, i + 2)`` on the
inbound AES direction, with bit 7 of the AES tag set to tell them from J0. J0 requests go first,
except that a keystream request the engine has refused keeps the port until it is taken, so a
request never changes while it waits. The issuer issues only while
the 32-entry keystream register file has room, so it can run one record ahead of the output. The
output engine reads the record address, sends the header beat and then 16 payload beats, each
the stored beat XOR the keystream. The buffer word of a payload beat is read from its bank once
for each beat, so that the upper half needs no register. A beat whose keystream came back with
``slot_valid`` low and every later beat are sent as zero, and the TLP ends with ``nullify``.

The release is a ``KIND_MWR`` of 64 DW to the record address, with byte enables 0xF, TC 0, no
attributes and not poisoned. A record that fails its tag, a replay and a zeroized record leave
as a marker with the ticket's number and ``last``.

Drops and events
----------------

.. list-table::
   :header-rows: 1

   * - Cause
     - Action
     - Counted when
   * - ``SEALED_DROP``, ``POISON_DROP``, ``HOLD_FULL_DROP``
     - piece dropped, logged, context ``DROP`` event
     - the piece is taken
   * - ``TAG_FAIL``, ``REPLAY``
     - marker, buffer scrubbed, context event
     - the scrub starts
   * - ``HOLD_TIMEOUT``
     - open buffer scrubbed
     - the scrub starts
   * - ``LINK_DOWN_DROP``
     - every open buffer scrubbed while ``host_link_up`` is low
     - the scrub starts
   * - ``ZEROIZE_DISCARD``
     - open buffers scrubbed, closed records dropped as markers
     - the scrub starts

Every buffer event is counted as its scrub starts, one buffer at a time, which serializes the
events of a zeroize or link down. A scrub waits one cycle when a piece drop reports its context
event in the same cycle.

The hold timeout runs on a shared phase of ``ceil(HOLD_TIMEOUT / 2)`` microseconds. An open
buffer is scrubbed after three phase ends, which is no earlier than the timeout and no later than
1.5 times the timeout plus 1.5 microseconds. A timeout of 0 frees a buffer after one phase end.

A zeroize of context ``c`` scrubs its open buffers at once and marks its closed buffers doomed.
A doomed record is still hashed, so the engine timing stays the same, but it skips the
anti-replay update unless it was already in the anti-replay pipeline, and it leaves as a marker
counted as ``ZEROIZE_DISCARD``. A record that the keystream issuer has already committed is
released, and when the key store has cleared the slot its keystream comes back invalid and the
TLP ends with ``nullify``.

Limits
------

These choices go beyond or narrow the interface specification:

* A metadata piece whose last unit closes no record retires its number with a marker after the
  releases of its earlier units, so that marker carries ``last`` in place of the last release.
* When a metadata unit finds all 16 buffers open, the units before it are kept and only the rest
  of the piece is dropped.
* A poisoned metadata piece abandons the open buffer of its first record only.
* The record index is the 32-bit ``record_index`` of the descriptor, and the upper four bytes of
  the AAD index are zero.
* A release counts as started once its keystream requests have begun, which can be before its
  header leaves.
* The ticket queue holds 32 entries. While it is full the stage takes no TLP, which can happen
  only while the output is stalled.

Performance
-----------

The unit testbench sends 2,000 records, each as one 256-byte data piece and one metadata piece,
with the output always ready. The stage takes 20.0 cycles per record, limited by the 20 input
beats of a record.

Area
----

The stage is measured inside ``gva_seal``, which ``make synth`` builds from
``rtl/np_track/gva_read_pkg.sv`` and the AES, GHASH and sealed-path file lists at the ASAP7 slow
corner with a clock of 1,876 ps. To synthesize it alone, run from the repository root::

   bash tools/synth.sh build/synth "gva_seal rtl/np_track/gva_read_pkg.sv rtl/aes/gva_aes_ctr.f rtl/ghash/gva_ghash.f rtl/seal/gva_seal.f"

.. list-table::
   :header-rows: 1

   * - Build of ``gva_seal``
     - Cells
     - Flip-flops
     - Slack
   * - anti-replay windows in flops
     - 27,562
     - 6,452
     - +39 ps
   * - anti-replay windows in a register file
     - 24,344
     - 4,419
     - +25 ps
   * - the same stage with the current outbound stage, sealed-read verifier and GHASH
     - 21,644
     - 4,108
     - -6 ps
   * - verify words in register files and release words read once per beat
     - 20,953
     - 3,609
     - +14 ps

The plan budget of ``gva_seal`` is 16,000 cells, which is still missed. The last two rows were
measured with the command above on the same synthesis version, and only the inbound stage differs
between them. The worst path of both runs from the anti-replay entry register file through the
low-half subtraction of the decide stage.

The largest register groups of the stage are listed below. The first column is from the
whole-design netlist before the anti-replay move, the others are from the ``gva_seal`` netlists
of the last three rows above.

.. list-table::
   :header-rows: 1

   * - Registers
     - Windows in flops
     - Windows in a register file
     - Current, before
     - Current, after
   * - anti-replay windows, marks and pipeline (``u_replay``)
     - 2,306
     - 273
     - 273
     - 273
   * - verify word and its upper half (``u_verify.word_q``, ``upper_q``)
     - 384
     - 384
     - 384
     - 0
   * - intake descriptor and beat (``u_intake.in_desc_q``, ``in_beat_q``)
     - 269
     - 269
     - 269
     - 269
   * - release upper half (``u_release.upper_q``)
     - 128
     - 128
     - 128
     - 0
   * - quarter bits of the buffer table (``u_table``)
     - 64
     - 64
     - 64
     - 64
   * - whole stage
     - 4,225
     - 2,273
     - 2,195
     - 1,696

The verify stage keeps the halves of up to two fetched words in two register files of two entries
each, so that the next buffer read can start while GHASH, which may stall, still takes the
previous word. The release stage reads each buffer word once per beat. Each bank then serves two
release reads for every word instead of one, which leaves fewer free cycles for the verify reads
and the scrub. The intake descriptor and beat registers load on gated clocks, the descriptor once
per TLP, and every field that remains is read while the TLP is in the intake. The record indexes
and quarter bits stay in flops because every piece compares or updates them in the cycle it is
taken.

The mark read-back later lost its bypass register (``u_replay.bypass_mark_q`` and its context,
68 bits), which the stale flag replaced, so ``u_replay`` now holds 208 bits and the stage 1,631.
Together with the outbound changes described in the outbound stage's notes, ``make synth`` gives
``gva_seal`` 20,252 cells, 3,153 flip-flops and 0 ps of slack on the same path as above.

Verification
------------

The unit testbench ``tb_gva_seal_inbound`` drives the stage together with the real
``gva_aes_ctr`` and ``gva_ghash`` and a key store model. It carries an AES-256-GCM reference of
its own, which it first checks against every vector of ``dv/tests/cases/gcm_records.hex``. It
checks the released plaintext of every record, the header fields, the posted number and
``last`` of every output, the order of numbers, the events and the slot holds.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - reference model against the vectors
     - the testbench's AES-GCM gives the ciphertext, H and tag of every vector
   * - vector records
     - 63 vector records in random pieces with metadata before, between or after them,
       repeated pieces and plain writes, released with the vector plaintext
   * - random records
     - 300 records and metadata groups of 2 to 4 records, forged tags, random gaps on the input
       and random backpressure on the output
   * - anti-replay window
     - counters equal to the mark, 63 and 64 below, a repeat inside the window, read-back, a
       restored mark, and counters on both sides of a carry of the low half
   * - restore around a check of the same context
     - a restore in every cycle from three before to three after the check is offered, with a
       counter below and one above the restored value, and three probes of the window after each
   * - mark read-back beside restores
     - the read-back of one context in every cycle around eight restores of it, each with one
       stale read and no older mark after the restored one
   * - back-to-back records of one context
     - metadata pieces that close four records of one context with repeated counters
   * - reset during anti-replay updates
     - reset while a check writes its entry, the sweep length and that checks wait for it, every
       mark cleared, a restore and a TLP offered in the first cycle after reset, a restore in the
       first cycle after the sweep, and records checked from the cleared windows
   * - every buffer closed with the output stalled
     - the stage stops taking TLPs and drops nothing
   * - every buffer open
     - the next new record is dropped and logged as ``HOLD_FULL_DROP``, the others complete
   * - rewrite after close
     - the rewrite opens a new buffer, the first record is released with its authenticated data
       and the second fails its tag
   * - hold timeout
     - freed within the bound and counted once
   * - rule breaks, poison and quarantine
     - drops, counts, context events and the abandoned buffer
   * - zeroize in every buffer state
     - closed records in the queue, in verify and waiting for release, and an open record
   * - throughput
     - 2,000 records at no more than 24 cycles per record

It takes ``+seed=N`` and ``+trace``, prints each test as it runs, ends with the line
``tb_gva_seal_inbound: N passed, M failed`` and exits non-zero on a failed test, an assertion or
the watchdog. A failed check outside a test, such as the ready check after a reset, counts as one
more failed test. Reset is asserted before the first clock edge, and the testbench stops at once
if that edge comes outside reset, so no check or assertion samples the random start state.

The testbench takes ``NUM_CONTEXTS``, ``NUM_HOLD_BUFFERS`` and ``RECORD_BYTES`` as parameters
with the product values as defaults, and its model follows them. ``tb_gva_seal_inbound_formal``
runs it at the formal sizes (test ``seal_in_formal``). There the vector records keep the first
four blocks of each vector, whose ciphertext does not depend on the record size, their context is
taken modulo the number of contexts, and their tag comes from the testbench's reference. Fixed
contexts of the tests are taken modulo the number of contexts, and metadata groups hold at most
as many records as there are buffers. Two checks apply at the product sizes only: a closed record
waits for verify with the output stalled only when there are more than seven buffers (the
verifier and the release queue take seven records), and the throughput target is the
specification's for 256-byte records, so at other sizes the figure is printed and not checked. At
the formal sizes the testbench measured 31.5 cycles per record (``make test ONLY=seal_in_formal``). The restore test learns the distance
from the first GHASH block to the check offer on a first record and checks the offset it reached
for every restore. The bound checker ``gva_seal_inbound_sva`` keeps a shadow of nonzero buffer words and
asserts that a buffer is free and zero when it is allocated, that only open buffers take data,
and that every release read comes from a buffer whose GHASH check matched and that has stayed
closed since. It also asserts that a refused AES request stays offered, unchanged, until it is
taken, because ``gva_seal`` shares the port with the sealed-read verifier on that rule. The checker keeps its own queue of the buffers in the order they enter verify and
takes the buffer of each release read from its bank address, so it does not rely on the design to
say which buffer passed.
``gva_seal_replay_sva`` checks the anti-replay pipeline: no operation enters while one of its
context is in stage 2 or 3, nothing is read while stage 2 is busy, nothing enters during the sweep,
every check has one result two cycles later, and no restore is lost or waits more than two
cycles after the sweep.

With Verilator, from the repository root and with ``BUILD`` set to a folder outside it::

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     -f dv/unit/seal_in/tb.f --top-module tb_gva_seal_inbound -Mdir $BUILD/seal_in
   $BUILD/seal_in/Vtb_gva_seal_inbound +seed=1
