# Guava-NTB

Guava-NTB is a PCIe Gen4 x4 non-transparent bridge for a secure enclave appliance. It sits between an enclave-facing (E) and a host-facing (H) endpoint controller, forwards plain traffic through translated windows, and seals the traffic of sealed windows with AES-256-GCM. Outbound writes are encrypted as they stream and followed by a metadata write, inbound records are held, verified and replay-checked before a byte reaches enclave memory, and enclave reads of sealed segments are fetched with their metadata, verified and decrypted before they return, or end with one Completer Abort. A descriptor-ring copy engine on side E spills plaintext records of enclave memory into sealed segments and fills them back, through the same paths. The design is hand-written SystemVerilog for ASAP7 at 533 MHz.

```
             E RX                                                          H TX
  enclave ──> rx_parse(E) ─> xlate(E) ─> seal outbound ───────────> tx_order(H) ──> host
  controller      │  │                  (encrypt, hash, metadata)  NP ▲  ▲ Cpl
                  │  └─ NP ─> np_track + cpl_buf (outbound reads) ─────┘  │
                  └─ BAR0 ─> svc(E) <──── doorbells, messages ────> svc(H)  │
                               │ sealed-path registers                     │
                               ▼                                           │
              gva_keys (key port) ── gva_aes_ctr ── gva_ghash              │
                               ▲                                           │
  enclave <── tx_order(E) <─ seal inbound <──────────── xlate(H) <─ rx_parse(H) <── host
  controller    ▲  ▲ Cpl    (hold, verify, replay, release)     │  │  controller
             NP │  └─ cpl_buf + np_track (inbound reads) <── NP ┘  └─ BAR0
             E TX                                                          H RX

  gva_copy (side E): spill writes and fill reads ─> rx_parse(E)     fill and status writes ─> tx_order(E) P
                     descriptor and spill reads <─> inbound reads   fill plaintext <── outbound reads
```

## Features that work

- Plain posted writes in both directions through two direct windows with 64-bit bases and a 64-segment LUT window, with translation by bit replacement, a 32-entry requester-ID filter per side, and splitting at the egress max payload size (128, 256 or 512 bytes). Plain 256-byte writes pass cut-through.
- Forwarded reads in both directions: 256-byte sub-requests within the egress max read request size, 32 tags per direction with generation bits, an 8 KiB completion buffer per direction, completions re-split at the 64-byte read completion boundary, completion timeout from 50 us to 50 ms, completer errors, and one final completion per read through timeout and link down.
- PCIe ordering by posted numbers and stamps: reads, completions and interrupts never pass an earlier posted write of the same direction, including the metadata write of a sealed record and the releases of inbound records.
- Keys: a write-only key port, 16 contexts with two key slots each, H and H squared computed at key load, refused key writes reported in `KEY_REFUSAL` and by interrupt, epochs with rollover at a record boundary and a receive grace period, send and receive salts, 64-bit counters with an exhaustion limit, raise-only counter restore, and zeroize by the key port or enclave link down.
- Outbound sealing: records of one to four TLPs, records of different contexts interleaved TLP by TLP, ciphertext streamed to the host, and a 32-byte metadata write behind each record. Every drop rule of the specification, counted per side and per context.
- Inbound records: 16 hold buffers, pieces in any order with the metadata before, between or after the data, verify, a 64-record anti-replay window per context with raise-only restore, release of plaintext to enclave memory only after the tag check, scrub of every buffer before reuse, hold timeout, quarantine after a programmable number of tag failures, and back-pressure instead of drops while closed records wait.
- Sealed reads: an enclave read of a sealed segment fetches the metadata of its records in groups of up to eight, then each whole record (two 128-byte halves at a host max read request size of 128), verifies every record with a per-tag partial GHASH so that completions of different records may interleave in any order, and returns the requested bytes decrypted, or one Completer Abort on a tag failure, a missing key, a quarantined context, a poisoned or failed completion, timeout or link down. Up to four sealed reads are in progress at once, later reads are not held behind them, and the first completion of a record is prepared while its tag is checked. A record holds its key slot until its tag check ends.
- Malformed, unsupported and refused requests answered with UR or dropped, counted and logged in a first-error header log.
- BAR0 registers on each side: 32 doorbells each way with masks, 4 message registers each way, 16 shared scratchpads, link events of the other side, interrupt vectors, 16 event counters kept in a register file with pending counts so that no event is lost and no read goes backward, the enclave-only translation controls, and on side E the sealed-path registers and interrupt. The register header is `sw/include/gva_regs.h`.
- Link down of either side: posted writes toward it dropped and counted, its TX queues flushed, reads toward it answered once with a Completer Abort, and on enclave link down every context zeroized.
- Copy engine (gva_copy): a ring of 32-byte descriptors in enclave memory, programmed through side E's BAR0 (ring base and size, producer and consumer index, control, status, error clear and three counters), fetched up to four per read with up to four descriptors in flight. Spill reads each record from enclave memory and sends it as one 256-byte write to its sealed segment, where the outbound stage seals it apart from the context's open record. Fill issues sealed reads of up to 4 KiB and writes the verified plaintext to enclave memory. Status words are written back in ring order, the engine's writes are ordered on E TX by a local stamp, and its requests share the inbound tags and the walker within the specification's caps. Format errors, refused requests, tag failures and the other causes of the specification stop the engine with a status for every started descriptor. What works is what the passing tests of the engine's unit testbench and the `top_copy_*` rows show; the failing rows are known issues.

Everything in the list above is checked by `make test`, apart from the cases in the known issues. See [Known issues](#known-issues) for what is not built or not met.

## Using it

| command | what it does |
|---|---|
| `make check` | the CI run: tool check, lint, elaboration check, the simulator's tests, mutants, coverage (which runs the Verilator tests) and the proofs |
| `make test` | vectors regenerated and cross-checked with OpenSSL, then every unit and top-level test of `dv/tests.list` in the team simulator and the Verilator rows of the list |
| `make lint` | Verilator `-Wall` and slang on each shipped build (`gva_bridge`, `gva_aes_ctr`, `gva_ghash`) |
| `make elab` | whole-design elaboration that refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the planted-fault table, each mutant run on a copy against its test, then a survivor's equivalence proof where its row has one (`dv/mutants/equiv/`), and the counts of killed, proved, waived and surviving rows; fails on a survivor without a passing proof, on a test run without a verdict, and on more than two waived rows in the table |
| `make coverage` | line and branch coverage of the RTL with Verilator over the unit and top-level tests, failing below 90%, and a report of the test plan's cover points |
| `make formal` | the bounded and unbounded SymbiYosys tasks side by side (see `doc/formal.rst`), failing on any result but a pass, or a missing `prove` task of a check listed as bounded only with its reason |
| `make synth` | synthesis of each unit and the whole design at the ASAP7 slow corner, with enable banks behind clock gates |
| `make pnr` | synthesis and layout of the whole design in one piece with the OpenROAD flow (about 45 minutes for 129,000 cells on a shared 8-core machine), sign-off timing at both corners, routing checks and equivalence of the routed netlist (see `doc/signoff.rst`) |
| `make gates` | top-level tests and a reset check from unknown state on the synthesized netlist |
| `make model` | Murphi models of the ordering protocol and the inbound record pipeline (needs the Debian package rumur) |

The test command is `make check`. `make test ONLY=REGEX` runs a subset of `dv/tests.list`, and `SIMULATORS=sim` leaves out the Verilator runs. The tools that run each step are listed in `tools/README.rst`, and `tools/flow.mk` holds their commands.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one folder per unit, with `.f` file lists; `rtl/gva_bridge.f` is the whole design and `rtl/gva_sim_models.f` the macro models for simulation |
| `dv/tb/` | top-level testbench, controller and memory models, reference model with an AES-GCM record model of its own, scoreboard and tests |
| `dv/unit/` | unit testbenches of the crypto cores, keys, both sealing stages, the seal registers, rx_parse with xlate, tx_order, the read path, svc and the copy engine |
| `dv/sva/` | checker modules bound to the units, and the test plan's cover points at the bridge ports |
| `dv/gate/` | gate-level test lists and the reset check of the synthesized netlist |
| `dv/formal/`, `dv/model/` | formal harnesses and Murphi models |
| `dv/mutants/` | the mutant table (deliberate test bugs) and its scripts |
| `dv/tests/cases/` | sealed-record test vectors and their generator's output |
| `doc/` | specification, design review, test plan, model checking, formal notes, sign-off notes and unit notes |
| `syn/` | timing constraints and the layout's settings |

## Measured results

The table gives the measured results of the current RTL. Where a figure misses its target, the known issues list it.

| target | requirement | measured | make target |
|---|---|---|---|
| first beat of a plain write, RX to TX | at most 12 cycles | 8 cycles, also with sealed traffic present | `make test` (top_perf, top_sealed_perf) |
| idle beats between back-to-back 256-byte plain writes | none | 0 | `make test` (top_perf, top_sealed_perf) |
| outbound sealing, one direction, 2,000 one-TLP records | at most 24 cycles per record | 20.01 | `make test` (top_sealed_perf) |
| outbound sealing, one direction, 2,000 four-TLP records | at most 24 cycles per record | 23.01 | `make test` (top_sealed_perf) |
| inbound records, one direction, 2,000 records | at most 24 cycles per record | 21.34 | `make test` (top_sealed_in_perf) |
| both directions sealing, 2,000 records each way | at most 40 cycles per record per direction | 36.05 inbound, 35.98 outbound | `make test` (top_sealed_in_perf) |
| read payload with a 1 us round trip, 4 KiB reads | at least 63.0 Gb/s | 64.09 Gb/s | `make test` (top_read_perf) |
| sealed-read latency, last completion beat to first plaintext beat, E TX free | at most 32 cycles | 14 cycles alone and 25 with the outbound direction sealing at full rate. While inbound records are released at full rate, at most 3 cycles from the later of the last completion beat and the end of the last earlier inbound release on E TX, and 60 to 95 cycles from the last completion beat, which includes the wait for those releases that the ordering rules require | `make test` (top_sealed_read_perf, top_sealed_read_inbound_perf) |
| sealed-read throughput with a 1 us host round trip, 4 KiB reads | goal of at least 45 Gb/s | 47.24 Gb/s over 256 records | `make test` (top_sealed_read_perf) |
| inbound records while 4 KiB sealed reads run, and sealed reads while inbound records arrive at full rate | none stated | 28.13 cycles per record, and 14.59 Gb/s | `make test` (top_sealed_read_inbound_perf) |
| copy engine spill, alone, 2,000 records in 4 KiB descriptors, 1 us round trip on both links | goal of at most 24 cycles per record | 35.19 at the top level (missed, known issue 19); 25.4 in the engine's unit testbench against models of the paths | `make test` (top_copy_perf, copy_rate_spill) |
| copy engine fill, same conditions | goal of at least 45 Gb/s | 31.64 Gb/s at the top level (missed, known issue 19); 49.4 Gb/s (22.1 cycles per record) in the unit testbench | `make test` (top_copy_perf, copy_rate_fill) |
| existing figures with the engine idle | unchanged | unchanged: every figure above was measured on the RTL with the engine | `make test` |
| area | at most 130,000 cells | 142,490 cells with the copy engine, 22,838 of them flip-flops, +53 ps (missed, known issue 17); 128,905 before the engine | `make synth` |
| mutants | 30, none surviving without a test or a proof | 85 in the table (deliberate test bugs, each applied to a copy): 79 killed, 6 proved equivalent by a tool (M71, M75 and M79 by eqy, M02, M03 and M80 by yosys's equivalence passes, the GHASH multiplier read as a black box for M02 and M03), none waived, none surviving. M79 and M80 are two surviving rows that had been dropped while their lines stayed in the design, put back with their original faults. M81 to M93 were drawn on the copy engine and the lines its hooks changed. M11, M14 and M40 follow their lines, and M59 runs against another seed, after the hooks moved them (the table's header says how) | `make mutants` |
| coverage | 90% of the RTL's lines and branches, and the test plan's cover points | 98.5% of 1,240 line points and 98.6% of 1,986 branch points over every unit test and every top-level test of the list, run once each in Verilator, no point excluded; 48 of 48 cover points of the test plan reached. Measured on the RTL of this tree, with the test list before `top_copy_spill_mps128` lost its known mark | `make coverage` |
| formal | five proofs at formal sizes | all five proved unbounded at the formal sizes. By k-induction at 2 contexts, 2 hold buffers and 64-byte records: no key and IV pair used twice and counters never wrap, no inbound beat before its tag check, a hold buffer zero before reuse. By k-induction: posted ordering of gva_tx_order. By parts at 4 tags and 64-byte records, each part by k-induction: one final completion per read, from the tag table with the timeout sweep, the request table with its splitter and their connection on the whole tracker, the completion buffer and the sealed walker (which also proves that metadata groups never hold every tag), composed in `doc/formal.rst` with ten links between the parts checked in simulation only (known issue 2), and the whole read path searched by `bmc` to 32 steps. The copy engine's properties, one status write per started descriptor with one end per engine request, and the local stamp of tx_order(E), are searched by `bmc` only, to 13 and 12 cycles (known issue 20). 32 tasks (three `prove` tasks listed as bounded only) pass in 728 s with 5 jobs beside a mutant and a coverage run. Seven harnesses of the earlier proofs were brought up to the hooks' new RAM word layouts and state, with invariants added and no property weakened (`doc/formal.rst`) | `make formal` |
| layout at 1,876 ps, both corners | every net routed, no DRC, no negative slack | not run on the RTL with the copy engine (known issue 17). On the RTL before it, met on 128,905 cells: every net routed, 0 router DRC violations, worst setup slack 0.000 ps at WC and BC (at borrowing clock-gate latches, with +355 ps and +1,123 ps to edge-triggered registers), worst hold slack +26.3 ps at WC and +3.3 ps at BC, routed netlist proved equal to the RTL through the synthesized netlist; 2,903 s on a shared machine | `make pnr` |
| gate level: one top-level test each of plain writes and reads and of a sealed record each way, and every control output known after reset from unknown state | pass | not run on the RTL with the copy engine, and no gate-level test of the engine exists (known issue 17). 4 of 4 passed on the netlist of the RTL before it (128,905 cells) | `make gates` |
| CI (`make check`) | about 30 minutes on 8 cores | 80 minutes in a clean-clone run with an empty HOME on 8 cores that a synthesis run and four proof runs shared, 240 minutes of CPU time, on a tree with the same RTL whose mutant and proof steps then failed. The coverage run was the longest step (80 minutes, its builds 22 minutes), and `seal_out_vlt` alone ran 18 minutes in it. The proofs took 12 minutes and the mutant table passed on its own after the fixes. On 2 cores the steps run one after another and would take well over two hours (known issue 16) | `.ci/run` |

Synthesis at the ASAP7 slow corner at 1,876 ps, with the RAM and register-file macros as library cells and not counted (`make synth`):

| unit | cells per instance | flip-flops | plan budget | instances | worst slack | release 1.0 |
|---|---|---|---|---|---|---|
| gva_aes_ctr | 43,857 | 5,699 | 44,000 | 1 | +8 ps | 43,407 |
| gva_ghash | 17,620 | 1,559 | 18,500 | 1 | +8 ps | 17,685 |
| gva_seal (outbound, inbound, sealed-read verifier, registers) | 18,016 | 2,996 | 16,000 | 1 | +16 ps | 21,226 |
| gva_keys | 3,904 | 465 | 3,500 | 1 | +16 ps | 5,498 |
| gva_rx_parse, side E (the engine input) | 3,055 | 707 | 5,500 for both | 2 | +3 ps | 2,879 |
| gva_xlate | 3,238 | 1,131 | 7,500 for both | 2 | +6 ps | 3,557 |
| gva_tx_order, side E (the engine input and local stamp) | 4,267 | 1,071 | 9,000 for both | 2 | +15 ps | 4,449 |
| gva_read_dir (gva_np_track and gva_cpl_buf), inbound, built without sealed reads | 9,075 | 1,731 | 15,000 for both | 1 | +27 ps | 8,920 |
| gva_read_dir, outbound, built with sealed reads | 13,596 | 2,186 | (with the row above) | 1 | +16 ps | not measured |
| gva_svc, side E | 5,001 | 1,096 | 9,000 for both | 2 | +10 ps | 4,819 |
| gva_copy | 9,154 | 927 | 3,500 with its hooks | 1 | +13 ps | |
| gva_bridge, whole design | 142,490 | 22,838 | 130,000 (target) | 1 | +53 ps | 140,189 |

The slack figures are the synthesis tool's estimate of the layout. Synthesis puts enable banks of 2 to 32 registers behind the library's clock gates and may keep a register as its complement (see `tools/README.rst`), so every figure of the current RTL includes both, and the release 1.0 column does not. The rows of gva_aes_ctr, gva_ghash and gva_keys were measured before the copy engine was added, which left their RTL unchanged. The layout row gives the sign-off timing of the RTL before the engine. Units synthesized alone carry port buffers that disappear in the whole design, so their sum is larger than the whole. The layout is described in `doc/signoff.rst`.

## Known issues

| # | issue | reason or best figure |
|---|---|---|
| 1 | Three units stay above their budgets in the plan: gva_seal 18,021 cells against 16,000, gva_keys 3,904 against 3,500, and the two read paths 20,319 (7,818 inbound and 12,501 outbound with sealed reads) together against 15,000. | The third round moved the read tracker's issue times and owners, the outbound stage's per-context state, the verifier's line queue and events, the key salts flags and the grace deadlines into register files, replaced 16 grace counters and the per-tag age counters by sweeps, and took the skid entry out of gva_tx_order. What is left in flops in these units is read for every tag or context in the same cycle (the busy, result and release scans of the verifier, the owners, generations and chain flags that the read tracker compares when a read ends, and the flags of the rollover search). Moving them would add a cycle to the issue, selection or zeroize paths. A register file of the verifier's tag contexts with zeroize by a walk saved another 550 cells and was taken back, because a zeroize then reached its reads up to 34 cycles later. The whole design went from 140,189 to 128,905 cells. Of that, clock gates in synthesis gave about 3,450 and registers of free polarity about 3,430, both measured on otherwise equal RTL, and the RTL changes about 4,400. |
| 2 | The property that every forwarded read gets exactly one final completion is proved by parts at the formal sizes, and ten links between the parts are not proven by any part. | They are listed in `doc/formal.rst` (Composition, Not proven), with the checkers that assert each of them in the unit and top-level tests. The whole path is also searched by `bmc` to 32 steps. |
| 3 | The "at least one" half of the read property rests on fairness bounds that are not all proven: the request table's bounds of 704 and 256 cycles, the walker's 16-cycle bounds for a free tag and a metadata line, and the send of a pending release. The walker's progress bound holds for the walker as a whole, not for each read. | Each part proves its own bound under its harness's fairness rules (see `doc/formal.rst`). A later read whose metadata keeps winning the free tags could hold back the data reads of an earlier one in the walker's free model. |
| 4 | At the formal sizes the whole bridge lints clean, and the sealing stages and the sealed read path run their unit tests (`seal_in_formal`, `seal_out_formal`, `read_sealed_formal`), but the sealed-read verifier's unit test and the top-level tests run at the product sizes only. The read-path proofs run at 64-byte records, where no record is read in two halves, so the second half of a record is checked in simulation only. | The verifier's unit model and the top-level testbench are written for 256-byte records and 16 contexts. |
| 5 | The equivalence proof of `make pnr` runs with the rule against new pulses on clocks and resets off. | The pulse rule ends the proof without an answer at the reset synchronizer, whose register finds no partner of its own when registers are matched freely. It is therefore replaced by a check that clocks pass only through buffers and clock gates and resets come only from the synchronizer. See `doc/signoff.rst`. |
| 6 | The elaboration check warns that registers clocked through the clock-gate wrapper race with registers on the main clock. | The check treats the clock gate as a black box and cannot see its latch. Both simulators give the same results. |
| 7 | The record index is 32 bits wide. | A LUT window that holds sealed segments must be at most 2^41 bytes, as the specification states. |
| 8 | `top_random` with seeds 6 and 7 once failed on an intermediate tree with an unexpected interrupt, which was never reproduced. | Seeds 5 to 30 pass, and 6, 7 and 17 run as `top_random_more`. |
| 9 | Under full-rate inbound releases, `top_sealed_read_inbound_perf` measures the sealed-read latency from the end of the earlier releases, as the specification states, and every read waits for such releases. The time of the tag check while inbound records verify is therefore spent inside that wait and not measured on its own. | A load that leaves no inbound record ahead of a read while other records still verify would measure it. Signal traces of the earlier replay load showed 14 cycles for the sealed path itself in every read. |
| 10 | A sealed read that has ended still holds the key slot of a record that its walker drops for a few cycles, from the record's lookup to its release, and a key write to that slot in that window is refused. | Before the record start was held until the verifier took it, the hold lasted a host round trip. |
| 11 | The outbound checker's rule that every AES request of a context uses a counter above every finished record of that context is turned off, with a printed line, for a context whose counter allocations fall. That happens in the `seal_out` unit testbench, whose key model takes counters from fixed vectors, so the rule is fully checked at the top level only. | The key store's own checker asserts that allocations rise. |
| 12 | The specification does not say which credit type a TLP with a reserved Fmt and Type returns. | The RX checker counts it as posted, because the bridge drops it without a completion. |
| 13 | The inbound Murphi model took 327 s, over the five-minute limit, on a machine with a load average near 60. | Its run on an idle machine was not measured. |
| 14 | Some new rules are checked by assertions only, with no test that fails when the rule is removed: the verifier's release windows that wait for blocks still in flight, the forwarding of the outbound record number in the cycle after a record start, and the grace sweep, which no proof covers. | The release hold keeps a released tag busy for about two more cycles anyway, and a one-beat record start cannot fail on output, so the ports show neither. The assertions of `gva_seal_read_sva`, `gva_seal_outbound_sva` and `gva_keys_sva` run in every test. |
| 15 | The top-level model takes the grace period to end between half and 1.5 times `SEAL_GRACE` plus 2 us, wider than the specification's bound of `SEAL_GRACE` plus 1 us and 17 cycles, in every test but `top_sealed_grace_edge`. | No other test writes a key or sends a record of the previous epoch near the end of grace. |
| 16 | `make check` took 80 minutes on a loaded 8-core machine against a goal of about 30, and at 240 minutes of CPU time it would pass the 120-minute limit on a 2-core machine. | The coverage run is the longest step: its top-level build takes about 22 minutes on one core, `top_read_end_race` repeats rounds until a timeout has fallen at every one of 40 offsets, and the copy engine added 13 top-level tests, a unit testbench and longer outbound and read-path unit tests. |
| 17 | The whole design with the copy engine is 142,490 cells (22,838 flip-flops, +53 ps), above the requirement of at most 130,000 (`make synth`). gva_copy alone is 9,154 cells (927 flip-flops) against a plan budget of 3,500 for the engine with all its hooks, and the hooks add about 3,300 more (per unit alone: rx_parse 2,769 to 3,055, xlate 3,207 to 3,238, read paths 7,818 and 12,501 to 9,075 and 13,596, tx_order 3,806 to 4,267, svc 4,810 to 5,001, gva_seal 18,021 to 18,016). `make pnr` and `make gates` were not run on the RTL with the engine, so the layout and gate-level rows give the RTL before it. | One area pass was made. It took the engine from 10,455 to 9,154 cells (its two 131-bit output registers, the request, write and fill header descriptor registers and the fetch address register went), moved the outbound stage's engine record into a spare row of its record table (gva_seal 19,697 back to 18,016) and narrowed the local-stamp wait counters and the joined-read fields of the read paths. The largest part of the engine left is its slot accounting (about 4,600 cells, 16-bit first-failure compares of six report sources in four slots). The plan's other source of room, about 2,400 cells out of gva_seal and the read paths, was not worked on. |
| 18 | Four top-level engine tests fail and stay in the list as known: `top_copy_mixed` (both seeds: flags where the model dates a fill read from its first host read instead of its walker entry, and counts enclave sealed reads that arrived between the two as earlier), `top_copy_host_down_meta` (after a host link down and up, spill records of a cancelled descriptor take counters but their data writes never reach H TX, and one metadata write leaves without its data write), `top_copy_links` (the sealed-read model leaves outcomes open after an enclave link down cuts off a fill read) and `top_copy_perf` (known issue 19). The second is a data fault of the design, so the engine is not fit for a release. | The cause of the missing spill data after the link came back was not looked into. The first and third are faults of the test's model, which cannot see when the walker takes a read or close its view of a read cut off by a link down. An earlier stop of traffic in `top_copy_mixed` and `top_copy_spill_mps128` was the test waiting for idle ports while its own side traffic still ran, and was fixed in the test. |
| 19 | The copy engine's rate goals are missed: spill 35.19 cycles per record (goal 24) and fill 31.64 Gb/s (goal 45) at the top level (`top_copy_perf`), and spill 25.4 cycles per record in the unit testbench (`copy_rate_spill`, known). | In the engine a slot is fetched again only after its descriptor retires, and the fetch waits for a read tag behind the spill reads and then a full round trip, while four descriptors at most are in flight. The larger gap at the top level was not analysed. |
| 20 | The engine's two properties are checked by bounded search only: `gva_copy_final` to 30 steps (13 cycles) for one status write per started descriptor and one end per request, and `gva_tx_order_local` to 28 steps (12 cycles) for the local stamp. The half of the engine property that every started descriptor eventually gets its status write is not checked by any proof. | k-induction would need invariants of the ring, the slot accounts, the issue stage, both completion paths and the posted queue, which are not written (`dv/formal/bounded_only.txt`). The same rules run as assertions in every simulation (`gva_copy_proof_sva`, `gva_tx_order_order_sva`). |
| 21 | A copy engine that holds its ready low inside a completion stops the shared output stage of that read path, so host completions (inbound path) or enclave completions (outbound path) wait behind it, and fill reads that a stalled engine holds can take the outbound data tags, since only walker entries are capped. A spill write can reach rx_parse(E) with a one-cycle gap, which E RX then waits out. | The engine stalls only behind the posted path of the same direction, which PCIe lets completions wait for. A parked beat per path would cost about 250 flops. The gap is a read-port bubble of the completion buffer, whose data is already whole, so it never waits on E RX. |
| 22 | The engine advances `COPY_CONSUMER` when a status write has entered tx_order(E), so after an enclave link down that flushes it, the consumer index can pass a descriptor whose status word never reached memory. The ordering model leaves out fetch reads, refusals, most outcomes, tag failures, timeouts, the caps, bus master enable, ring wrap, restart after a stop and a link that comes back up. | The specification tells you to check `DONE` in the status word after an enclave link down. The model's limits are in `doc/model_checking.rst`. |
| 23 | `gva_rx_route.sv` (about 714 lines) and `gva_tx_order.sv` (about 640 lines of logic) are longer than the split guide of about 600 lines of logic. Synthesis warns that two reads in `gva_svc_counters.sv` can index past entry 18 of 19. | Splitting the two files was left for a later change. The counter index never passes 18, because the update round wraps at the last counter. |
| 24 | Engine reads can wait long for inbound read tags under a full host read load: a host read enters the splitter as soon as a request entry is free, and then takes the next tag that frees, while an engine read is taken only when a tag is free in the same cycle. In one `top_copy_mixed` run the spill reads of two descriptors waited about 9,000 to 10,000 cycles, and finished. | The specification gives the tag that frees to a waiting host read, and says that the intake alternates. Holding the host read at the intake while it is the engine's turn would change the read tracker's proofs and tests, which were not rerun for it. |

## Documents

- `doc/interface.rst`: ports, streams, windows, request handling, ordering, registers and the rules of the sealed path
- `doc/design_review.rst`: faults found in the plan and the tests that cover them
- `doc/test_plan.rst`: the tests and what they check
- `doc/model_checking.rst`: the Murphi models
- `doc/formal.rst`: the formal proofs
- `doc/signoff.rst`: layout, equivalence and gate-level tests
- `doc/units/`: notes on each unit
