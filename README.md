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
- Forwarded reads in both directions: 256-byte sub-requests within the egress max read request size, 32 tags per direction with generation bits, an 8 KiB completion buffer per direction, completions re-split at the 64-byte read completion boundary, completion timeout from 50 us to 50 ms counted from when the sub-request leaves TX, completer errors, and one final completion per read through timeout and link down.
- PCIe ordering by posted numbers and stamps: reads, completions and interrupts never pass an earlier posted write of the same direction, including the metadata write of a sealed record and the releases of inbound records. Posted writes, the copy engine's writes and completions pass a read that waits for its NPH credit on TX.
- Keys: a write-only key port, 16 contexts with two key slots each, H and H squared computed at key load, refused key writes reported in `KEY_REFUSAL` and by interrupt, epochs with rollover at a record boundary, seen by the next record of the context even when it follows back to back, and a receive grace period, send and receive salts, 64-bit counters with an exhaustion limit, raise-only counter restore, and zeroize by the key port or enclave link down.
- Outbound sealing: records of one to four TLPs, records of different contexts interleaved TLP by TLP, ciphertext streamed to the host, and a 32-byte metadata write behind each record. Every drop rule of the specification, counted per side and per context.
- Inbound records: 16 hold buffers, pieces in any order with the metadata before, between or after the data, verify, a 64-record anti-replay window per context with raise-only restore, release of plaintext to enclave memory only after the tag check, scrub of every buffer before reuse, hold timeout, quarantine after a programmable number of tag failures, and back-pressure instead of drops while closed records wait.
- Sealed reads: an enclave read of a sealed segment fetches the metadata of its records in groups of up to eight, then each whole record (two 128-byte halves at a host max read request size of 128), verifies every record with a per-tag partial GHASH so that completions of different records may interleave in any order, and returns the requested bytes decrypted, or one Completer Abort on a tag failure, a missing key, a quarantined context, a poisoned or failed completion, timeout or link down. A read counts the case that ends it once, and issues no host read once it has ended. Up to four sealed reads are in progress at once, later reads are not held behind them, and the first completion of a record is prepared while its tag is checked. A record holds its key slot until its tag check ends.
- Malformed, unsupported and refused requests answered with UR or dropped, counted and logged in a first-error header log.
- BAR0 registers on each side: 32 doorbells each way with masks, 4 message registers each way, 16 shared scratchpads, link events of the other side, interrupt vectors, 16 event counters kept in a register file with pending counts so that no event is lost and no read goes backward, the enclave-only translation controls, and on side E the sealed-path registers and interrupt. The register header is `sw/include/gva_regs.h`.
- Link down of either side: posted writes toward it dropped and counted, a sealed record's metadata write dropped whenever the TLP that completed the record was dropped or flushed, its TX queues flushed, reads toward it that have reached the tag allocator answered once with a Completer Abort, a one-beat TLP still offered on its TX sent on the new link and charged to its credits, with the tag of such a read header kept until its completion or timeout, and on enclave link down every context zeroized.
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
| `make synth` | synthesis of each unit and the whole design at the ASAP7 slow corner, with enable banks behind clock gates, failing where a unit's estimated slack is negative |
| `make pnr` | layout of the design unit by unit with the OpenROAD flow: each of the 16 units of `syn/layout_units.txt` synthesized, laid out, timed at each corner, checked for routing and proved equal to its RTL (see `doc/signoff.rst`) |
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
| `syn/` | timing constraints, the layout's settings and unit list, and its sign-off scripts |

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
| sealed-read latency, last completion beat to first plaintext beat, E TX free | at most 32 cycles | 14 cycles alone and 25 with the outbound direction sealing at full rate. While inbound records are released at full rate, at most 3 cycles from the later of the last completion beat and the end of the last earlier inbound release on E TX, and 60 to 95 cycles from the last completion beat, which includes the wait for those releases that the ordering rules require. With records of four sealed reads verifying together beside full-rate outbound sealing, 46 to 86 cycles from the record's last completion beat, and at most 57 from the later of that beat and the end of the previous completion on E TX, which the specification's bound does not cover because other records' blocks wait to be hashed | `make test` (top_sealed_read_perf, top_sealed_read_inbound_perf, top_sealed_read_perf_together) |
| sealed-read throughput with a 1 us host round trip, 4 KiB reads | goal of at least 45 Gb/s | 47.24 Gb/s over 256 records | `make test` (top_sealed_read_perf) |
| inbound records while 4 KiB sealed reads run, and sealed reads while inbound records arrive at full rate | none stated | 28.13 cycles per record, and 14.59 Gb/s | `make test` (top_sealed_read_inbound_perf) |
| copy engine spill, alone, 2,000 records in 4 KiB descriptors, 1 us round trip on both links | goal of at most 24 cycles per record | 35.19 at the top level (missed, known issue 19); 25.4 in the engine's unit testbench against models of the paths | `make test` (top_copy_perf, copy_rate_spill) |
| copy engine fill, same conditions | goal of at least 45 Gb/s | 31.64 Gb/s at the top level (missed, known issue 19); 49.4 Gb/s (22.1 cycles per record) in the unit testbench | `make test` (top_copy_perf, copy_rate_fill) |
| existing figures with the engine idle | unchanged | unchanged: every figure above was measured on the RTL with the engine | `make test` |
| area | at most 130,000 cells | 139,715 cells with the copy engine, 23,039 of them flip-flops, +4 ps, at synthesis effort 3 (missed, known issue 17); 128,905 before the engine | `make synth` |
| mutants | 30, none surviving without a test or a proof | 106 in the table (deliberate test bugs, each applied to a copy): 98 killed, 8 proved equivalent by a tool (M71, M75, M79, M110 and M111 by eqy, M02, M03 and M80 by yosys's equivalence passes, the GHASH multiplier read as a black box for M02 and M03), none waived, none surviving, in the whole-table run of the clean-clone CI run. M79 and M80 are two surviving rows that had been dropped while their lines stayed in the design, put back with their original faults. M81 to M93 were drawn on the copy engine and the lines its hooks changed, M94 and M95 on the metadata-write fate of tx_order(H), M96 to M104 on the walker's end gate, M105 on the read paths' job register rule, and M106 to M111 on the TX credit recheck, the held-TLP charge and the held read's queued tag. M11, M14, M40, M60, M63 and M96 to M102 follow their lines, and M59 runs against another seed, after later changes moved them (the table's header says how) | `make mutants` |
| coverage | 90% of the RTL's lines and branches, and the test plan's cover points | 98.5% of 1,262 line points and 98.6% of 2,012 branch points over every unit test and every top-level test of the list, run once each in Verilator, no point excluded, and 48 of 48 cover points of the test plan reached, in the clean-clone rehearsal of the current tree | `make coverage` |
| formal | five proofs at formal sizes | all five proved unbounded at the formal sizes. By k-induction at 2 contexts, 2 hold buffers and 64-byte records: no key and IV pair used twice and counters never wrap, no inbound beat before its tag check, a hold buffer zero before reuse. By k-induction: posted ordering of gva_tx_order. By parts at 4 tags and 64-byte records, each part by k-induction: one final completion per read, from the tag table with the timeout sweep, the request table with its splitter and their connection on the whole tracker, the completion buffer and the sealed walker (which also proves that metadata groups never hold every tag), composed in `doc/formal.rst` with twelve links between the parts checked in simulation only (known issue 2), and the whole read path searched by `bmc` to 32 steps. The copy engine's properties, one status write per started descriptor with one end per engine request, and the local stamp of tx_order(E), are searched by `bmc` only, to 13 and 12 cycles (known issue 20). The TX credit rule is proved by k-induction at the ports of gva_tx_order, with the controller's own TLPs and link flaps. In the clean-clone rehearsal of the current tree, 31 of 34 tasks passed with 4 jobs in 1,152 s, among them the `bmc` tasks of the whole read path, the posted ordering and the local stamp with abc `bmc3` in 401, 143 and 408 s, and the three `prove` tasks listed as bounded only were reported as such. The tag-table, whole-path, glue and range harnesses were brought up to the TX report of sent sub-requests, with invariants added and no property weakened (`doc/formal.rst`) | `make formal` |
| layout at 1,876 ps, both corners, with the controllers modelled at the ports | every net routed, no DRC, no negative slack, routed netlist proved equal to the RTL | met by each of the 16 units, laid out alone (the requirements allow unit by unit past 40,000 cells; known issue 34): every net routed, 0 router DRC violations, worst setup slack 0.000 ps at both corners (clock-gate latches that borrow time; the worst setup path among the reported ones that ends at a flip-flop is +7.2 ps at WC, in the outbound read path), worst hold slack +35.8 ps at WC (gva_bridge_glue) and +3.1 ps at BC (inbound read path), each corner timed alone; every routed netlist proved equal to its synthesized netlist and every synthesized netlist to its RTL, that of gva_svc of side E from reset. 700 s for all 16 on 8 cores with three units at once, beside synthesis and simulations. The per-unit figures are in `doc/signoff.rst` | `make pnr` |
| gate level: one top-level test each of plain writes and reads and of a sealed record each way, and every control output known after reset from unknown state | pass | 4 of 4 passed on the synthesized netlist of the current RTL (139,715 cells, at effort 3). No gate-level test of the copy engine exists | `make gates` |
| CI (`make check`) | about 30 minutes on 8 cores | 38 minutes (2,284 s wall, 257 minutes of CPU time) in a clean-clone rehearsal of the current tree with an empty HOME, on 8 cores with a review job beside it: lint, elaboration, the tests (200 passed, 9 known), the mutant table, coverage and the proofs all passed | `.ci/run` |

Synthesis at the ASAP7 slow corner at 1,876 ps, with the RAM and register-file macros as library cells and not counted (`make synth`):

| unit | cells per instance | flip-flops | plan budget | instances | worst slack | release 1.0 |
|---|---|---|---|---|---|---|
| gva_aes_ctr | 43,857 | 5,699 | 44,000 | 1 | +8 ps | 43,407 |
| gva_ghash | 17,569 | 1,559 | 18,500 | 1 | +25 ps | 17,685 |
| gva_seal (outbound, inbound, sealed-read verifier, registers) | 17,950 | 2,997 | 16,000 | 1 | +4 ps | 21,226 |
| gva_keys | 4,006 | 467 | 3,500 | 1 | +7 ps | 5,498 |
| gva_rx_parse, side E (the engine input) | 3,026 | 707 | 5,500 for both | 2 | +8 ps | 2,879 |
| gva_xlate | 3,231 | 1,131 | 7,500 for both | 2 | +33 ps | 3,557 |
| gva_tx_order, side E (the engine input and local stamp) | 4,472 | 1,132 | 9,000 for both | 2 | +10 ps | 4,449 |
| gva_read_dir (gva_np_track and gva_cpl_buf), inbound, built without sealed reads | 9,882 | 1,763 | 15,000 for both | 1 | +5 ps | 8,920 |
| gva_read_dir, outbound, built with sealed reads | 14,586 | 2,223 | (with the row above) | 1 | +11 ps | not measured |
| gva_svc, side E | 4,993 | 1,096 | 9,000 for both | 2 | +8 ps | 4,819 |
| gva_copy | 8,842 | 927 | 3,500 with its hooks | 1 | +6 ps | |
| gva_bridge_glue (reset synchronizer, RX port opening, NPH credit sums, event merge) | 56 | 3 | | 1 | +360 ps | |
| gva_bridge, whole design, at effort 3 | 139,715 | 23,039 | 130,000 (target) | 1 | +4 ps | 140,189 |

The slack figures are the synthesis tool's estimate of the layout. The whole design is synthesized at effort 3 and the units at the default effort 2: at effort 2 the whole design is 144,226 cells and its estimate misses the clock by 11 ps, on a path from the enclave link status port into the outbound read path. Synthesis puts enable banks of 2 to 32 registers behind the library's clock gates and may keep a register as its complement (see `tools/README.rst`), so every figure of the current RTL includes both, and the release 1.0 column does not. Every row was measured on the current RTL with the port constraints of `syn/gva.sdc` (a DFFHQNx1 register driving each input and one data pin of it loading each output). Units synthesized alone carry port buffers that disappear in the whole design, so their sum is larger than the whole. The layout is described in `doc/signoff.rst`.

## Known issues

| # | issue | reason or best figure |
|---|---|---|
| 1 | Three units stay above their budgets in the plan: gva_seal 17,950 cells against 16,000, gva_keys 4,006 against 3,500, and the two read paths 24,468 (9,882 inbound and 14,586 outbound with sealed reads) together against 15,000 (`make synth`). | The third round moved the read tracker's issue times and owners, the outbound stage's per-context state, the verifier's line queue and events, the key salts flags and the grace deadlines into register files, replaced 16 grace counters and the per-tag age counters by sweeps, and took the skid entry out of gva_tx_order. What is left in flops in these units is read for every tag or context in the same cycle (the busy, result and release scans of the verifier, the owners, generations and chain flags that the read tracker compares when a read ends, and the flags of the rollover search). Moving them would add a cycle to the issue, selection or zeroize paths. A register file of the verifier's tag contexts with zeroize by a walk saved another 550 cells and was taken back, because a zeroize then reached its reads up to 34 cycles later. The whole design went from 140,189 to 128,905 cells. Of that, clock gates in synthesis gave about 3,450 and registers of free polarity about 3,430, both measured on otherwise equal RTL, and the RTL changes about 4,400. |
| 2 | The property that every forwarded read gets exactly one final completion is proved by parts at the formal sizes, and twelve links between the parts are not proven by any part. | They are listed in `doc/formal.rst` (Composition, Not proven), with the checkers that assert each of them in the unit and top-level tests. The whole path is also searched by `bmc` to 32 steps. |
| 3 | The "at least one" half of the read property rests on fairness bounds that are not all proven: the request table's bounds of 704 and 256 cycles, the walker's 16-cycle bounds for a free tag and a metadata line, and the send of a pending release. The walker's progress bound holds for the walker as a whole, not for each read, and its step and progress bounds are proved only in runs where no source of an end (a completer error, a failing result or a timeout of a walker read) comes without the end, although such a source holds a step for a cycle. | Each part proves its own bound under its harness's fairness rules (see `doc/formal.rst`). A later read whose metadata keeps winning the free tags could hold back the data reads of an earlier one in the walker's free model. |
| 4 | At the formal sizes the whole bridge lints clean, and the sealing stages and the sealed read path run their unit tests (`seal_in_formal`, `seal_out_formal`, `read_sealed_formal`), but the sealed-read verifier's unit test and the top-level tests run at the product sizes only. The read-path proofs run at 64-byte records, where no record is read in two halves, so the second half of a record is checked in simulation only. | The verifier's unit model and the top-level testbench are written for 256-byte records and 16 contexts. |
| 5 | The equivalence proofs of `make pnr` run with the rule against new pulses on clocks and resets off. | The pulse rule ended the proof of the whole design without an answer at the reset synchronizer, whose register finds no partner of its own when registers are matched freely. It is therefore replaced by a check that clocks pass only through buffers and clock gates and resets come only from the reset input. See `doc/signoff.rst`. |
| 6 | The elaboration check warns that registers clocked through the clock-gate wrapper race with registers on the main clock. | The check treats the clock gate as a black box and cannot see its latch. Both simulators give the same results. |
| 7 | The record index is 32 bits wide. | A LUT window that holds sealed segments must be at most 2^41 bytes, as the specification states. |
| 8 | `top_random` with seeds 6 and 7 once failed on an intermediate tree with an unexpected interrupt, which was never reproduced. | Seeds 5 to 30 pass, and 6, 7 and 17 run as `top_random_more`. |
| 9 | Under full-rate inbound releases, `top_sealed_read_inbound_perf` measures the sealed-read latency from the end of the earlier releases, as the specification states, and every read waits for such releases. The time of the tag check while inbound records verify is therefore spent inside that wait and not measured on its own. | A load that leaves no inbound record ahead of a read while other records still verify would measure it. Signal traces of the earlier replay load showed 14 cycles for the sealed path itself in every read. |
| 10 | A sealed read that has ended still holds the key slot of a record that its walker drops for a few cycles, from the record's lookup to its release, and a key write to that slot in that window is refused. | Before the record start was held until the verifier took it, the hold lasted a host round trip. |
| 11 | The outbound checker's rule that every AES request of a context uses a counter above every finished record of that context is turned off, with a printed line, for a context whose counter allocations fall. That happens in the `seal_out` unit testbench, whose key model takes counters from fixed vectors, so the rule is fully checked at the top level only. | The key store's own checker asserts that allocations rise. |
| 12 | The tests at the formal sizes (`top_formal_sizes_*`) run in a directed testbench of their own, whose expected values are written from the specification without a reference model. Only its own-credit race and held-TLP link flap tests drive TX with finite credits, and it checks no RX credit. | The top-level reference model is written for 256-byte records and 16 contexts (known issue 4). The testbench's records come from Python's cryptography package and are checked against its own AES-GCM before any is sent. |
| 13 | The inbound Murphi model took 327 s, over the five-minute limit, on a machine with a load average near 60. | Its run on an idle machine was not measured. |
| 14 | Some new rules are checked by assertions only, with no test that fails when the rule is removed: the verifier's release windows that wait for blocks still in flight, the forwarding of the outbound record number in the cycle after a record start, and the grace sweep, which no proof covers. | The release hold keeps a released tag busy for about two more cycles anyway, and a one-beat record start cannot fail on output, so the ports show neither. The assertions of `gva_seal_read_sva`, `gva_seal_outbound_sva` and `gva_keys_sva` run in every test. |
| 15 | The top-level model takes the grace period to end between half and 1.5 times `SEAL_GRACE` plus 2 us, wider than the specification's bound of `SEAL_GRACE` plus 1 us and 17 cycles, in every test but `top_sealed_grace_edge`. | No other test writes a key or sends a record of the previous epoch near the end of grace. |
| 16 | On a 2-core machine `make check` runs its steps one after another, and at the 223 minutes of CPU time of the last clean-clone rehearsal it would pass the 120-minute limit. | The coverage run is the longest step: its top-level build takes about 22 minutes on one core, `top_read_end_race` repeats rounds until a timeout has fallen at every one of 40 offsets, and the copy engine added 13 top-level tests, a unit testbench and longer outbound and read-path unit tests. |
| 17 | The whole design with the copy engine is 139,715 cells (23,039 flip-flops, +4 ps, at synthesis effort 3), above the requirement of at most 130,000 (`make synth`). gva_copy alone is 8,842 cells (927 flip-flops) against a plan budget of 3,500 for the engine with all its hooks, and the hooks add about 3,300 more. | One area pass was made on the engine and its hooks. It took the engine from 10,455 to 9,154 cells (its two 131-bit output registers, the request, write and fill header descriptor registers and the fetch address register went), moved the outbound stage's engine record into a spare row of its record table and narrowed the local-stamp wait counters and the joined-read fields of the read paths. The largest part of the engine left is its slot accounting (about 4,600 cells, 16-bit first-failure compares of six report sources in four slots). The plan's other source of room, about 2,400 cells out of gva_seal and the read paths, was not worked on. | |
| 18 | Three top-level engine tests fail and stay in the list as known: `top_copy_mixed` (both seeds: flags where the model dates a fill read from its first host read instead of its walker entry, and counts enclave sealed reads that arrived between the two as earlier), `top_copy_links` (the sealed-read model leaves an outcome open when a key write meets a sealed read that may take or end a key-slot hold) and `top_copy_perf` (known issue 19). | Both are faults of the test's model, which cannot see when the walker takes a read or when a sealed read takes or ends a slot hold. `top_copy_host_down_meta`, which failed on lone metadata writes and missing spill data after a host link down and up, passes since a metadata write shares the fate of the TLP that completed its record, which was the cause of both. |
| 19 | The copy engine's rate goals are missed: spill 35.19 cycles per record (goal 24) and fill 31.64 Gb/s (goal 45) at the top level (`top_copy_perf`), and spill 25.4 cycles per record in the unit testbench (`copy_rate_spill`, known). | In the engine a slot is fetched again only after its descriptor retires, and the fetch waits for a read tag behind the spill reads and then a full round trip, while four descriptors at most are in flight. The larger gap at the top level was not analysed. |
| 20 | The engine's two properties are checked by bounded search only: `gva_copy_final` to 30 steps (13 cycles) for one status write per started descriptor and one end per request, and `gva_tx_order_local` to 28 steps (12 cycles) for the local stamp. The half of the engine property that every started descriptor eventually gets its status write is not checked by any proof. | k-induction would need invariants of the ring, the slot accounts, the issue stage, both completion paths and the posted queue, which are not written (`dv/formal/bounded_only.txt`). The same rules run as assertions in every simulation (`gva_copy_proof_sva`, `gva_tx_order_order_sva`). |
| 21 | A copy engine that holds its ready low inside a completion stops the shared output stage of that read path, so host completions (inbound path) or enclave completions (outbound path) wait behind it, and fill reads that a stalled engine holds can take the outbound data tags, since only walker entries are capped. A spill write can reach rx_parse(E) with a one-cycle gap, which E RX then waits out. | The engine stalls only behind the posted path of the same direction, which PCIe lets completions wait for. A parked beat per path would cost about 250 flops. The gap is a read-port bubble of the completion buffer, whose data is already whole, so it never waits on E RX. |
| 22 | The engine advances `COPY_CONSUMER` when a status write has entered tx_order(E), so after an enclave link down that flushes it, the consumer index can pass a descriptor whose status word never reached memory. The ordering model leaves out fetch reads, refusals, most outcomes, tag failures, timeouts, the caps, bus master enable, ring wrap, restart after a stop and a link that comes back up. | The specification tells you to check `DONE` in the status word after an enclave link down. The model's limits are in `doc/model_checking.rst`. |
| 23 | `gva_rx_route.sv` (about 714 lines), `gva_tx_order.sv` (about 710 lines of logic), `gva_keys_lookup.sv` (663 lines) and `gva_tx_order_posted.sv` (606 lines of logic) are longer than the split guide of about 600 lines of logic. Synthesis warns that two reads in `gva_svc_counters.sv` can index past entry 18 of 19. | Splitting the four files was left for a later change. The counter index never passes 18, because the update round wraps at the last counter. |
| 24 | Engine reads can wait long for inbound read tags under a full host read load: a host read enters the splitter as soon as a request entry is free, and then takes the next tag that frees, while an engine read is taken only when a tag is free in the same cycle. In one `top_copy_mixed` run the spill reads of two descriptors waited about 9,000 to 10,000 cycles, and finished. | The specification gives the tag that frees to a waiting host read, and says that the intake alternates. Holding the host read at the intake while it is the engine's turn would change the read tracker's proofs and tests, which were not rerun for it. |
| 25 | A rollover can still fall between a copy-engine record's allocation and its hand-over to the cipher, when the context's own open record is abandoned by a failed piece in those few cycles, and the engine record then issues under the previous slot. A failure, a record end and a second failure of one context within two cycles can lose the second failure's record-boundary report, so the context's record-open flag stays set until its next record ends. A rollover that waits for its context's keystream requests holds back due rollovers of other contexts, for at most one piece's requests. | Found by reading the key store and the outbound decide stage after the record-boundary change. No test reaches them. `a_roll_after_issue` of `gva_keys_sva` checks the cycle in which a rollover is decided, not the cycle in which it takes effect. |
| 26 | The metadata-write fate logic and the engine's report queue of tx_order(H) are covered by no proof, because both tx_order harnesses build side E. The fate rule relies on the outbound stage offering the metadata write before the TLP that completed its record can leave H TX, which the checkers assert as an order but not as a timing. | Both are checked by `gva_tx_order_sva`, `gva_tx_order_order_sva`, the unit test `tx_order_records` and `top_sealed_meta_link_flap`. |
| 27 | A read whose sub-request never leaves TX, because the completer side holds its ready or credits back for ever with its link up, never times out. | The timeout counts from the sub-request's departure, as Reads specifies. |
| 28 | While the sealed-read verifier holds its line ready low, a line of an ended read that is still offered keeps the completion intake of the outbound read path waiting until it is taken. | An offer is held until taken, as the handshake rules require, so the verifier takes the stale line before the intake moves on. |
| 29 | The reference model does not compare the byte count and lower address of UR and CA completions, accepts `CPL_ERROR` and `CPL_TIMEOUT` of the copy engine's own reads on either side, and keeps one of the orders of a two-step register write that the specification leaves undefined. `top_sealed_meta_link_flap` accepts either fate for a TLP taken on E RX within 128 cycles of a change of the host link, which is wider than the specification's window of one cycle at the TX queue, and `top_sealed_read_fail_count` does not cover two records of one read that fail with different cases, or quarantine. The sealed-read model and the read scoreboard close their expectations when the test lowers `link_up`, two cycles before the bridge sees it, so a host read that TX holds back past a link fall could be reported as unmatched. | The model does not track how many bytes of a read left before its error, the specification does not make clear which side counts the engine's reads, and the TX queue's entry time is not seen at the ports. Which record ends a read whose records fail with different cases depends on timing. |
| 30 | `a_line_hold` of `gva_seal_read_sva` is reached by the unit tests `read_sealed` and `read_sealed_formal` but not by the committed top-level tests. | An early random version of `top_sealed_read_middle_fail` reached it once. |
| 31 | `gva_keys_registers` finds the key blocks of absent contexts by bit masks, which is right only when `NUM_CONTEXTS` is a power of two. At the formal sizes, lint of the whole bridge warns that `check_context[3:1]` of `gva_seal_read.sv` is unused. | Both sizes that the project builds (16 and 2 contexts) are powers of two. `make lint` lints the product sizes only. |
| 32 | The lines that the fixes of the rollover boundary, the timeout start, the sealed-read end and counts, the cipher port hold, the absent context blocks and the aperture segment changed have no mutant rows of their own. | The table gained M94 and M95 on the metadata-write fate. Rows on the other changed lines were not drawn. |
| 33 | The top-level tests cannot tell a host read that the bridge issues in the cycle of a sealed read's end, or just after it, from one issued before the end while H TX stays busy. `top_sealed_read_middle_fail` flags only host reads that surely came after the end: on a tag freed after the Completer Abort, or after H TX has settled for 16 cycles with ready, credits and nothing offered. | The cycle of issue is not seen at the ports. The unit test `read_sealed` races each kind of end against each kind of walker step at -3 to +3 cycles and checks the issue at the tracker's output, the checkers `a_no_issue_after_end` and `a_walk_issue_attached` run in every test, and `end_issue_a` proves the rule for the walker at its ports. |
| 34 | `make pnr` lays out the design unit by unit, so a path between two units is timed in each layout only up to the unit's port, against a budget of 30 % of the period on the far side, and the two halves together may need more than the period. Only the synthesis estimate of `make synth` times the whole design in one piece. The repair steps of the flow time both corners together, with one port clock latency that spans the trees of both, so they pad some port paths more than their corner needs; the sign-off times each corner alone. The netlist of the whole design in one piece could not be proved equal to the RTL (no answer after up to 2,791 s, about 1,700 registers without a partner), and `gva_svc` of side E is proved only from reset. | The requirements allow a layout unit by unit past 40,000 cells. A layout of the whole design with the laid-out units as blocks, which would time the paths between them, was not built. Each unit is proved equal to its RTL alone (`doc/signoff.rst`, Equivalence). |
| 35 | A read that waits in a TX orderer's NP queue, or a completion held at the orderer's input, while 2,048 or more posted TLPs of its flow pass it, is not sent when its credit returns: `top_probe_pnum_wrap_read` and `top_probe_pnum_wrap_cpl` and their `top_formal_sizes_` rows fail, in both directions, with the request still on TX 101,040 cycles after its credit returned. By the same reading of the design, an interrupt request held at its input while the controller does not take the interrupt before it is exposed too. This is a hang. | Posted numbers are 12 bits, and a request's stamp is compared with the issued count over half the number space, so once 2,048 posted numbers have passed it the compare reads the stamp as not reached. The request then waits until 4,096 have passed, and for ever if the posted traffic stops. With 2,047 writes the probes pass, and with 4,200 they pass again. Not mended: the request would need to keep that its stamp was reached, at the queue's input or per entry. |

## Documents

- `doc/interface.rst`: ports, streams, windows, request handling, ordering, registers and the rules of the sealed path
- `doc/design_review.rst`: faults found in the plan and the tests that cover them
- `doc/test_plan.rst`: the tests and what they check
- `doc/model_checking.rst`: the Murphi models
- `doc/formal.rst`: the formal proofs
- `doc/signoff.rst`: layout, equivalence and gate-level tests
- `doc/units/`: notes on each unit
