Design review
=============

The plan of the bridge was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported faults they could show. A second reading of the plan against the requirements added six more cases. Each fault below changed the plan or the specification. The last column names the test or run that covers it.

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
     - ``top_sealed_in_rewrite`` (a rewrite of a closed record's piece opens a new buffer, and the authenticated plaintext is released), the Murphi inbound pipeline model (``make model``), and the inbound checker's assertion that no release beat leaves for a record whose tag did not match (``gva_seal_inbound_sva``, in every test).
   * - R2
     - critical
     - Link down zeroizes a context and resets its counter, the same key is reloaded, and the next record reuses an IV.
     - Counters, epochs and anti-replay state survive zeroize and link down. An enclave-only raise-only write restores a counter after reset.
     - ``top_sealed_keys`` (enclave link down and up keeps the counter, and no counter is used twice after the key is reloaded) and the ``keys`` unit test (counters never decrease and a restore never lowers one, checked by ``gva_keys_sva``).
   * - R3
     - critical
     - Zeroize lands in the middle of a sealed TLP, and later blocks use an all-zero key.
     - A slot-valid bit travels with every key read through the AES pipeline. An invalid keystream block is sent as zeros, the TLP is nullified, and verifiers fail the record.
     - ``aes`` unit test (invalid slots give zero blocks with slot-valid low), ``seal_out`` unit test (zeroize in the middle of a TLP: zeros and ``nullify``), ``seal_in`` unit test (zeroize at random points), ``top_sealed_keys`` (zeroize while a sealed TLP leaves and inside a four-TLP record) ``top_sealed_in_events`` (zeroize with records open, in verify and waiting), and ``top_sealed_read_keys`` and the ``seal_read`` unit test (zeroize while a sealed read's data or metadata is held and between two completions of a record: one Completer Abort and no plaintext).
   * - R4
     - critical
     - After reset the LUT macro holds random contents, and an unprogrammed segment reads as valid and plain.
     - Segment valid and enable bits, requester-ID entries and key-slot valid bits are reset flops.
     - ``top_random_init`` and ``top_random_init_2state`` (simulator's random start state): the host touches every unprogrammed segment and gets UR or a drop. Segment control now sits in a register file behind a reset flop per segment that records a write since reset, so an unwritten segment reads as zero.
   * - R5
     - high
     - Enclave credits stall and all 16 hold buffers fill with complete records, so the next authentic record is dropped.
     - With no buffer free and one closed, the inbound stage stops taking posted TLPs. Drop only when every buffer is open.
     - ``top_sealed_in_full`` (closed records wait for withheld enclave credits: host posted TLPs stall and nothing is dropped, then every buffer open and the next record's piece is dropped as ``HOLD_FULL_DROP``) and the Murphi inbound pipeline model.
   * - R6
     - high
     - An outbound record's metadata write follows its data, and a read stamped after the data passes the metadata write.
     - Each posted TLP or marker carries a last flag, and a number counts as sent only when its last-flagged TLP or marker has gone.
     - Murphi ordering model (``make model``), ``tx_order`` unit test, ``top_ordering``, ``top_random``, ``top_sealed_out`` (metadata write behind its record's data), ``top_sealed_in`` (one metadata TLP releasing several records with a read behind it), and the posted-ordering proof of gva_tx_order (``make formal``, k-induction).
   * - R7
     - high
     - A sealed read holds the inbound GHASH accumulator while its second completion waits behind posted writes that wait for an inbound record's verify.
     - Three GHASH clients, each with its own accumulators.
     - ``ghash`` unit test (three clients with random gaps) and ``top_sealed_read_mix`` (a sealed read whose data arrives as two completions, with an inbound sealed record and plain host writes taken between them, in six rounds).
   * - R8
     - high
     - The enclave's max payload size is 128 bytes, and a 256-byte write is sent as one TLP.
     - tx_order splits posted writes at the egress max payload size.
     - ``tx_order`` unit test (splits at 128, 256 and 512), ``top_mps_split``, ``top_sealed_out`` (host max payload 128, 256 and 512 with data and metadata split) and ``top_sealed_in`` (releases split at the enclave's max payload size).
   * - R9
     - high
     - A sealed read's metadata arrives after its data, so the first plaintext beat leaves 34 to 38 cycles after the last completion beat.
     - Data is read only after its metadata, and the verifier hashes lines as they are written.
     - ``top_sealed_read_perf``: 14 cycles alone and 25 cycles with the outbound direction sealing at full rate, with the first completion prepared while the tag check runs, and ``top_sealed_read_inbound_perf`` with inbound records released at full rate.
   * - R10
     - medium
     - A 32-byte metadata read per record ties up a tag and a 256-byte slot, which halves sealed-read throughput.
     - Metadata is fetched in groups of eight records, up to three groups ahead.
     - ``top_sealed_read_order`` (sixteen sealed reads out at once with plain reads mixed in, up to 24 sealed-read host reads outstanding) and ``top_sealed_read_perf`` (17.83 Gb/s with a 1 us host round trip over 256 records, limited because one sealed read at a time holds the NP queue head).
   * - R11
     - medium
     - The area table underestimated AES and the flop-based per-context state.
     - Per-record state goes to register-file macros, and the crypto cores are synthesized first.
     - ``make synth`` (figures in the README). The target is missed and listed as a known issue.
   * - R12
     - medium
     - Buffers of one single-port hold macro need 32 accesses per record, over the 24-cycle target.
     - Buffer words are interleaved across both macros and written two beats at a time.
     - ``top_sealed_in_perf``: 20.36 cycles per record with only the inbound direction sealing, and 35.16 with both, over 2,000 records.
   * - R13
     - medium
     - A single-cycle anti-replay check does not fit the clock period.
     - The check runs in up to three stages, with an interlock.
     - ``top_sealed_in_replay`` (back-to-back records of one context through the anti-replay pipeline), the Murphi inbound pipeline model, and ``make synth`` (gva_seal meets the clock with +8 ps).
   * - R14
     - low
     - With a 128-byte max read request size, a 256-byte data read per sealed record is illegal.
     - The record's data is read as two sequential halves.
     - ``top_sealed_read`` (host max read request sizes 128, 256 and 512), ``top_sealed_read_order`` (a step at 128), ``top_sealed_read_forge`` (poisoned first half, failed first half and forged second half at 128) and the ``read_sealed`` unit test (both halves on one tag).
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
     - ``top_sealed_read_order`` (completions of two sealed reads interleaved line by line, A0, B0, A1, B1, both pass) and the ``seal_read`` unit test (lines of several records interleaved line by line with back-pressure).
   * - S4
     - high
     - Both directions of a context share one key and salt, so the bridge's record ``n`` and the peer's record ``n`` use the same key and IV.
     - Each context has separate send and receive salts that must differ. Sealed reads use the send salt.
     - ``top_sealed_keys`` and ``top_sealed_in_forge`` (a context with equal salts seals and opens nothing), ``top_sealed_in`` (records opened with the receive salt).
   * - S5
     - high
     - A verified record waits for enclave credits past the grace period, the key manager reloads the previous slot, and the release pass makes keystream from the new key.
     - A key write to a slot is refused while any record or sealed read verified under it has not finished.
     - ``top_sealed_in_rollover`` (a key write to the previous slot after grace is refused with reason 3 while a verified record of that slot waits, and taken once the record has left) and ``top_sealed_read_keys`` (the same refusal while a sealed read's record holds the slot, and the write taken once the read has ended).
   * - S6
     - high
     - After a bridge reset the anti-replay mark is lost, so the host replays saved records that still verify.
     - An enclave-only raise-only restore of the replay mark, which marks the window below it as seen, is required before a used key is reloaded.
     - ``top_sealed_in_replay`` (records kept for after a reset are replays once the mark has been restored, and the whole window below it is seen).

Review of the area, sealed-read and formal-size changes
-------------------------------------------------------

The plan was changed to move the anti-replay state and the event counters into register files, to pipeline sealed reads across requests, to prepare the first plaintext beat of a sealed read before its verdict, and to make the formal sizes module parameters. A reviewer with only the requirements and the changed plan worked cases through it, and each fault below changed the plan.

.. list-table:: Faults found in the changed plan
   :header-rows: 1
   :widths: 5 9 34 28 24

   * - #
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - T1
     - critical
     - A started record keeps the inbound AES port and GHASH slot until its last block. With every hold buffer closed, a sealed read's next completion waits behind a host posted write that the full inbound stage will not take, and the closed records wait for the engines that the sealed read holds. The same rule delays a sealed read's hash by about 36 cycles.
     - The inbound engines are arbitrated block by block among clients with a block ready, sealed reads first. While closed inbound records wait for verify, the walker spaces the data reads of new records at least 68 cycles apart, so inbound verify keeps at least half of the slots.
     - ``top_sealed_read_split_wait`` (a sealed read split into two completions with an inbound record and plain writes between them, four sealed reads in flight), ``top_sealed_read_inbound_perf`` (inbound records per cycle while sealed reads run, and sealed-read latency while inbound records are released, measured from the end of the earlier releases that the ordering rules make it wait for), the ``read_sealed`` unit test (spacing of new data reads while verify waits) and the ``seal_read`` unit test (``verify_waiting`` and results under full outbound load).
   * - T2
     - high
     - A check writes mark 1,005 two cycles after a restore to 1,000 read the old entry, and the restore then writes 1,000 over 1,005, so a replay of counter 1,005 is accepted.
     - No operation enters the anti-replay pipeline while one on the same context is in it. A restore keeps the larger mark and marks the window below the restored value as seen. Checks wait for the post-reset sweep.
     - The ``seal_in`` unit test (a restore at every offset from -3 to +3 cycles around a check of the same context, back-to-back records of one context, reset in mid-update, the sweep, and an access in the first cycle after the sweep and after reset), the inbound Murphi model with restores (``make model``), ``gva_seal_replay_sva`` in every test, and ``top_sealed_replay_edge`` (counters 64, 63 and 0 behind the mark, back-to-back records and a restore racing records of the same context).
   * - T3
     - high
     - Host link down with a 4 KiB sealed read in the walker, two metadata groups held and four data reads out. The read gets its Completer Abort, but its groups, keystream entries and walker entry are never freed, and after a few link flaps every enclave read hangs.
     - A sealed read that ends retires its walker entry within a fixed bound, cancels its unissued host reads, frees its groups and keystream entries at once, and lets issued tags drain through the timeout and generation path. The link-down flush answers walker entries without tags.
     - ``top_sealed_read_timeout_stages`` (completion timeout with four sealed reads in flight at each stage, then a full sealed and plain read load that must complete), ``top_sealed_read_link_stages`` (the same with host link down, two rounds of every stage), ``top_sealed_read_abort_load`` (tag failure, poison and zeroize with four reads in flight, then a full load) and the ``read_sealed`` unit test (walker full at link down and timeout, then a full load).
   * - T4
     - high
     - At 4 tags two sealed reads spend every tag on metadata groups before any data read can go, the groups are held until their records verify, and every read hangs.
     - Metadata groups hold at most the tag count minus one tags and slots, and the walker's depth and look-ahead follow the tag count.
     - ``top_sealed_read_tags`` (all 32 tags in use by sealed and plain reads), the ``read_sealed`` unit test (every tag in use with the walker full) and the read-final proof at 4 tags (see the formal notes for its status).
   * - T5
     - medium
     - Counter k holds 10 with 2 pending. The update pipeline takes the pending 2, and a register read in the next cycle returns 10, between two reads of 12.
     - A register read adds the stored count, the pending count and any increment of the same counter still in the update pipeline.
     - The ``svc`` unit test (a counter read in every cycle of its updates, events on every counter in every cycle against an independent count, reset in mid-update and the first access after the sweep) with the never-decrease assertion of ``gva_svc_sva``, and ``top_counter_monotonic`` (a counter read in every cycle while its events occur and clears arrive).

Review of the third area round
------------------------------

The plan was changed again to cut area in gva_seal, the read paths and gva_keys: per-tag fields of the read tracker in register files with a timeout sweep, a short pairing key for the hold buffers, register-file banks in the outbound stage and the sealed-read verifier, and swept grace timers. A reviewer with only the requirements and the changed plan worked cases through it, and each fault below changed the plan.

.. list-table:: Faults found in the plan of the third area round
   :header-rows: 1
   :widths: 5 9 34 28 24

   * - #
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - U1
     - high
     - Context 1 has records 5 and 21 open under a short key of context and four low index bits. Record 21's data matches record 5's buffer. Keeping keys unique holds record 21's data at the head of the host posted stream with record 5's metadata behind it until the hold timeout, and dropping it loses the record.
     - The short key is dropped. The inbound table keeps its exact compare of context and full record index in flops.
     - ``top_sealed_in_index_pairs`` (two open records of one context whose indexes differ by 16, 64 and 256, data pieces interleaved and metadata last, each pair authentic and with either tag forged, and groups of four).
   * - U2
     - high
     - The timeout sweep reads tag 9 as valid and expired in cycle s and acts in s+2. The host link goes down in s+1, the flush aborts tag 9's request, and the sweep aborts it a second time. Or a read is issued onto the index in the cycle of the sweep's read, and the new read is aborted at once.
     - The sweep acts only if the tag is still valid in its flop and its index was not issued, ended or flushed since the read, and otherwise skips it until the next pass. The grace sweep of gva_keys follows the same rule against rollover and zeroize.
     - The ``read_dir`` and ``read_sealed`` unit tests (a link down, a last completion and a new issue at every offset from -3 to +3 cycles around the sweep's visit of the same tag), the ``keys`` unit test (rollover and zeroize at every offset from -3 to +3 cycles around the grace sweep's read of the context, and lookups in every cycle of a grace end), ``top_read_end_race`` (a read ended by a link down, its last completion or its timeout at 40 consecutive offsets from a new read's issue), ``top_sealed_grace_edge`` (zeroize and a second rollover at 20 consecutive offsets around the end of grace), the sweep assertions of ``gva_np_track_sva`` and ``gva_keys_sva`` in every test, and the tag-table part of the read-completion proof (see the formal notes).
   * - U3
     - medium
     - The listed structural changes remove about 1,400 to 2,400 register bits, an estimated 3,000 to 8,000 cells, against a gap of 10,189 cells, and the rest was left to an optional synthesis setting.
     - Enable banks go behind clock gates, by the wrapper in the RTL or by synthesis, whichever the equivalence check and the layout accept. Synthesis gates them with the library's clock gate, and the equivalence check reads its hints.
     - ``make synth`` (whole design), ``make pnr`` (layout at both corners with the clock-gating checks, and the equivalence proofs of the synthesized and routed netlists) and ``make gates``.

Review of the copy engine
-------------------------

The plan was extended with the descriptor-ring copy engine (gva_copy) and its hooks in rx_parse(E), the read trackers, both completion buffers, the outbound stage and both tx_order instances. A reviewer with only the requirements and the changed plan worked cases through it, and each fault below changed the plan.

.. list-table:: Faults found in the plan of the copy engine
   :header-rows: 1
   :widths: 5 9 34 28 24

   * - #
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - V1
     - critical
     - The enclave's max payload size is 128 bytes, so a 256-byte spill read returns as two completions. cpl_buf(inbound) starts the internal completion after the first one, rx_parse(E) picks the internal input at a TLP boundary and then waits for lines that are still on E RX behind it, and E RX stops for good. The same setting makes decode refuse every 256-byte spill write as malformed.
     - cpl_buf(inbound) starts a spill completion only when every line of the record is in its slot, so an internal TLP in rx_parse(E) never waits on E RX. Internal writes are checked against the record size, not the enclave's max payload size.
     - ``top_copy_spill_mps128`` (spill at an enclave max payload size of 128 bytes, the read completions split at the 64-byte RCB, with enclave posted writes between them), which passes; ``read_dir`` (an engine read split at a max read request size of 128 bytes and joined into one completion at a max payload size of 128) and ``rx_xlate`` (engine writes checked against the record size at a max payload size of 128), which also pass.
   * - V2
     - high
     - The enclave writes record r of context c as four 64-byte TLPs while the engine spills record s of context c. The round robin gives P0, S, P1, P2, P3. S starts a new record while r is open, so r is abandoned, P1 to P3 are dropped, and every later read of r fails its tag check.
     - The outbound stage seals an internal spill TLP, which is always one whole record, without reading, closing or replacing the context's open-record entry.
     - ``top_copy_spill_interleave`` (an enclave record of four TLPs with engine spill records of the same context merged between every pair of its pieces) and the ``engine_between`` case of ``seal_out``, both passing.
   * - V3
     - high
     - The host returns posted credits slowly, so the last records of a spill descriptor are still in tx_order(H) P when the outbound stage reports them sealed. The status says done, software frees the pages, and a host link down then flushes the writes.
     - A spill record is done only when tx_order(H) reports its metadata write sent, or its drop or flush. A flushed record fails with cause ``LINK_DOWN``.
     - ``top_copy_host_down_meta`` (host link down while a spill descriptor's records wait in tx_order(H) P under withheld host posted credits), which fails as a known issue after the link comes back up; ``tx_order`` (metadata reports sent, and flushed under withheld credits and link down) and ``copy`` (a flushed metadata write fails its record), which pass.
   * - V4
     - medium
     - A walker entry is held about 2.6 us for a 4 KiB fill read, so three entries give at most about 38 Gb/s against the goal of 45 Gb/s. 24 tags held about 575 cycles each give about 25.4 cycles per spill record against 24.
     - The caps of 24 tags and three walker entries apply only while a request of the side's own waits, and the next tag or entry that frees goes to it. Spill fetches several descriptors per read.
     - ``top_copy_caps`` (host reads and enclave sealed reads that arrive while the engine holds every tag and walker entry), which passes, and ``top_copy_perf`` (fill and spill rates over 2,000 records), which misses both goals and is a known issue.
   * - V5
     - medium
     - A fill fails and the engine queues four status writes in tx_order(E) P behind withheld enclave posted credits, then sets its status register. An enclave read of the register is stamped only with the inbound flow's posted number, so its completion leaves E TX ahead of the status writes and software reads a stale status word. Any completion or forwarded host read could pass an engine write in the same way.
     - tx_order(E) counts internal writes as they enter its P queue, and every NP request, completion and interrupt that enters its queues after one waits until it has been sent. The engine changes a register or raises its interrupt only after the writes that the change reports have entered tx_order(E) P.
     - ``top_copy_local_stamp`` (register reads and host reads of enclave memory in every cycle around engine writes held by withheld enclave posted credits, checked by the top-level ordering checker), ``tx_order`` (reads, completions and interrupts every cycle around held engine writes) and the bounded proof ``gva_tx_order_local``, all passing.
