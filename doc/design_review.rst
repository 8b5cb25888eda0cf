Design review
=============

The plan of the bridge was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported faults they could show. A second reading of the plan against the requirements added six more cases. Each fault below changed the plan or the specification. The last column names the test or run that covers it, and says so where the part is not built yet and the case waits in the test plan.

.. list-table:: Faults found in the plan
   :header-rows: 1
   :widths: 5 9 34 28 24

   * - #
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - critical
     - A host record is verified, then the host rewrites one data piece before the release pass reads the buffer again, so unauthenticated plaintext reaches the enclave.
     - A complete record closes its hold buffer, which takes no writes until scrubbed. The verify queue carries counter, epoch and tag. A later piece opens a new buffer.
     - Murphi inbound pipeline model (``make model``). Top-level rewrite test not built yet (sealed path).
   * - R2
     - critical
     - Link down zeroizes a context and resets its counter, the same key is reloaded, and the next record reuses an IV.
     - Counters, epochs and anti-replay state survive zeroize and link down. An enclave-only raise-only write restores a counter after reset.
     - Specification, rules of the sealed path. Not built yet (gva_keys).
   * - R3
     - critical
     - Zeroize lands in the middle of a sealed TLP, and later blocks use an all-zero key.
     - A slot-valid bit travels with every key read through the AES pipeline. An invalid keystream block is sent as zeros, the TLP is nullified, and verifiers fail the record.
     - ``aes`` unit test (invalid slots give zero blocks with slot-valid low, checker ``a_*_invalid_zero``). Top-level zeroize tests not built yet.
   * - R4
     - critical
     - After reset the LUT macro holds random contents, and an unprogrammed segment reads as valid and plain.
     - Segment valid and enable bits, requester-ID entries and key-slot valid bits are reset flops.
     - ``top_random_init`` and ``top_random_init_2state`` (simulator's random start state): the host touches every unprogrammed segment and gets UR or a drop.
   * - R5
     - high
     - Enclave credits stall and all 16 hold buffers fill with complete records, so the next authentic record is dropped.
     - With no buffer free and one closed, the inbound stage stops taking posted TLPs. Drop only when every buffer is open.
     - Murphi inbound pipeline model. Directed test not built yet.
   * - R6
     - high
     - An outbound record's metadata write follows its data, and a read stamped after the data passes the metadata write.
     - Each posted TLP or marker carries a last flag, and a number counts as sent only when its last-flagged TLP or marker has gone.
     - Murphi ordering model (``make model``), ``tx_order`` unit test, ``top_ordering`` and ``top_random``, and the posted-ordering proof (``make formal``).
   * - R7
     - high
     - A sealed read holds the inbound GHASH accumulator while its second completion waits behind posted writes that wait for an inbound record's verify.
     - Three GHASH clients, each with its own accumulators.
     - ``ghash`` unit test (three clients with random gaps). Top-level test not built yet.
   * - R8
     - high
     - The enclave's max payload size is 128 bytes, and a 256-byte write is sent as one TLP.
     - tx_order splits posted writes at the egress max payload size.
     - ``tx_order`` unit test (splits at 128, 256 and 512) and ``top_mps_split``.
   * - R9
     - high
     - A sealed read's metadata arrives after its data, so the first plaintext beat leaves 34 to 38 cycles after the last completion beat.
     - Data is read only after its metadata, and the verifier hashes lines as they are written.
     - Not built yet (sealed reads). Latency measurement in the test plan.
   * - R10
     - medium
     - A 32-byte metadata read per record ties up a tag and a 256-byte slot, which halves sealed-read throughput.
     - Metadata is fetched in groups of eight records, up to three groups ahead.
     - Not built yet (sealed reads).
   * - R11
     - medium
     - The area table underestimated AES and the flop-based per-context state.
     - Per-record state goes to register-file macros, and the crypto cores are synthesized first.
     - ``make synth`` (figures in the README).
   * - R12
     - medium
     - Buffers of one single-port hold macro need 32 accesses per record, over the 24-cycle target.
     - Buffer words are interleaved across both macros and written two beats at a time.
     - Not built yet (gva_seal). Throughput measurement in the test plan.
   * - R13
     - medium
     - A single-cycle anti-replay check does not fit the clock period.
     - The check runs in up to three stages, with an interlock.
     - Murphi inbound pipeline model. Timing not built yet.
   * - R14
     - low
     - With a 128-byte max read request size, a 256-byte data read per sealed record is illegal.
     - The record's data is read as two sequential halves.
     - Not built yet (sealed reads).
   * - S1
     - high
     - The controller's own MSI-X writes use posted credits that the bridge does not count, so after about 98 interrupts the credit test fails and posted writes to the host stop for good.
     - The TX credit port carries, per type, the credits that the controller consumes for its own TLPs, and the bridge adds them to its consumed count.
     - ``tx_order`` unit test (own consumption across the 8- and 12-bit wrap) and ``top_irq_credits`` (over 300 host interrupts with 32 posted header credits).
   * - S2
     - high
     - The 3-bit tag generation wraps within microseconds, so a late completion for a timed-out read matches a later read on the same index.
     - A generation advances only when a read on its index times out, and an index whose generation would wrap rests for a full timeout period.
     - ``read_dir`` unit test (timeouts with late completions, which are dropped).
   * - S3
     - high
     - Completions of two sealed reads interleave, and the verifier's single GHASH state mixes them.
     - The sealed-read verifier keeps a partial GHASH per data-read tag.
     - Specification, rules of the sealed path. Not built yet (sealed reads).
   * - S4
     - high
     - Both directions of a context share one key and salt, so the bridge's record ``n`` and the peer's record ``n`` use the same key and IV.
     - Each context has separate send and receive salts that must differ. Sealed reads use the send salt.
     - Specification, record format. Not built yet (gva_keys).
   * - S5
     - high
     - A verified record waits for enclave credits past the grace period, the key manager reloads the previous slot, and the release pass makes keystream from the new key.
     - A key write to a slot is refused while any record or sealed read verified under it has not finished.
     - Specification, rules of the sealed path. Not built yet (gva_keys).
   * - S6
     - high
     - After a bridge reset the anti-replay mark is lost, so the host replays saved records that still verify.
     - An enclave-only raise-only restore of the replay mark, which marks the window below it as seen, is required before a used key is reloaded.
     - Specification, rules of the sealed path. Not built yet (gva_keys, gva_seal).
