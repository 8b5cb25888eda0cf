# Guava-NTB

Guava-NTB is a PCIe Gen4 x4 non-transparent bridge for a secure enclave appliance. It sits between an enclave-facing (E) and a host-facing (H) endpoint controller and forwards plain traffic through translated windows. Its sealed windows will carry traffic sealed with AES-256-GCM; the two crypto cores exist and are tested on their own, and the sealing units that use them are not built yet. The design is hand-written SystemVerilog for ASAP7 at 533 MHz.

```
             E RX                                                     H TX
  enclave ──> rx_parse(E) ─> xlate(E) ─> seal outbound (pass) ─> tx_order(H) ──> host
  controller      │  │                                      NP ▲  ▲ Cpl
                  │  └─ NP ─> np_track + cpl_buf (outbound reads)┘  │
                  └─ BAR0 ─> svc(E) <──── doorbells, messages ────> svc(H)
                                                                    │
  enclave <── tx_order(E) <─ seal inbound (pass) <─ xlate(H) <─ rx_parse(H) <── host
  controller    ▲  ▲ Cpl                                         │  │  controller
             NP │  └─ cpl_buf + np_track (inbound reads) <── NP ─┘  └─ BAR0
             E TX                                                     H RX

  gva_aes_ctr (AES-256, one block per cycle) and gva_ghash (GF(2^128), three clients)
  are built and tested alone; they are not yet connected to the bridge.
```

## Features that work

- Plain posted writes in both directions through two direct windows with 64-bit bases and a 64-segment LUT window, with translation by bit replacement, a 32-entry requester-ID filter per side, and splitting at the egress max payload size (128, 256 or 512 bytes). Plain 256-byte writes pass cut-through.
- Forwarded reads in both directions: 256-byte sub-requests within the egress max read request size, 32 tags per direction with generation bits, an 8 KiB completion buffer per direction, completions re-split at the 64-byte read completion boundary, completion timeout from 50 us to 50 ms, completer errors, and one final completion per read through timeout and link down.
- PCIe ordering by posted numbers and stamps: reads, completions and interrupts never pass an earlier posted write of the same direction.
- Malformed, unsupported and refused requests answered with UR or dropped, counted and logged in a first-error header log.
- BAR0 registers on each side: 32 doorbells each way with masks, 4 message registers each way, 16 shared scratchpads, link events of the other side, interrupt vectors, 16 event counters, and the enclave-only translation controls. The register header is `sw/include/gva_regs.h`.
- Link down of either side: posted writes toward it dropped and counted, its TX queues flushed, reads toward it answered once with a Completer Abort.
- Credits: per-type TX credit gating that includes the credits the controller spends on its own TLPs, and RX credit release.
- The crypto cores on their own: gva_aes_ctr (14-stage AES-256 forward cipher, round keys expanded beside the data, slot-valid bit carried with every block) and gva_ghash (two-stage multiplier, three clients with their own accumulators, save and restore, constant-time tag compare).

Everything in the list above is checked by `make test`. See [Known issues](#known-issues) for what is not built.

## Using it

| command | what it does |
|---|---|
| `make check` | the CI run: tool check, lint, elaboration check, mutants and tests |
| `make test` | vectors regenerated and cross-checked with OpenSSL, then every unit and top-level test |
| `make lint` | Verilator `-Wall` and slang on each shipped build (`gva_bridge`, `gva_aes_ctr`, `gva_ghash`) |
| `make elab` | whole-design elaboration that refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the planted-fault table, each mutant run on a copy against its test |
| `make synth` | synthesis of each unit and the whole design at the ASAP7 slow corner |
| `make formal` | SymbiYosys bounded checks of posted ordering (10 cycles after reset) and of at most one final completion per read (14 cycles); `FORMAL_PROVE=1` adds the unbounded attempts |
| `make coverage` | line and branch coverage of the RTL with Verilator, over the unit and top-level tests |
| `make model` | Murphi models of the ordering protocol and the inbound record pipeline (needs the Debian package rumur) |

The test command is `make check`; on a clean clone with 8 cores it took about 3.5 minutes. `make test ONLY=REGEX` runs a subset of `dv/tests.list`. The tools that run each step are listed in `tools/README.rst`, and `tools/flow.mk` holds their commands.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one folder per unit, with `.f` file lists; `rtl/gva_bridge.f` is the whole design and `rtl/gva_sim_models.f` the macro models for simulation |
| `dv/tb/` | top-level testbench, controller and memory models, reference model, scoreboard and tests |
| `dv/unit/` | unit testbenches of the crypto cores, rx_parse with xlate, tx_order, the read path and svc |
| `dv/sva/` | checker modules bound to the units |
| `dv/formal/`, `dv/model/` | formal harnesses and Murphi models |
| `dv/mutants/` | the mutant table (deliberate test bugs) and its scripts |
| `dv/tests/cases/` | sealed-record test vectors and their generator's output |
| `doc/` | specification, design review, test plan, model checking, formal notes and unit notes |
| `syn/` | timing constraints |

## Measured results

| target | requirement | measured | make target |
|---|---|---|---|
| first beat of a plain write, RX to TX | at most 12 cycles | 9 cycles | `make test` (top_perf) |
| idle beats between back-to-back 256-byte plain writes | none | 0 over 64 writes (1088 beats in 1088 cycles) | `make test` (top_perf) |
| read payload with a 1 us round trip, 4 KiB reads | at least 63 Gb/s | 63.54 Gb/s (read path unit testbench) | `make test` (read_dir) |
| AES blocks per cycle | 1 | 1.000 (544 blocks in 544 cycles) | `make test` (aes) |
| GHASH multiplies per cycle, lone client | 1 | 1.000; two directions alternate at 0.5 each | `make test` (ghash) |
| tag compare time | same for pass and fail | 19 cycles alone, 36 with the other direction busy, both outcomes | `make test` (ghash) |
| area | at most 130,000 cells | see the synthesis table | `make synth` |
| mutants | 30, none surviving without a test or a proof | 25 drawn, 23 killed, 2 waived as equivalent | `make mutants` |
| line and branch coverage | 90% | 98.9% of line points and 98.5% of branch points (Verilator's points; continuous assignments carry none) | `make coverage` |
| formal | proofs at formal sizes | bounded checks pass at 10 and 14 cycles after reset in 612 s; unbounded proofs undecided after 1,200 s each | `make formal` |

Synthesis at the ASAP7 slow corner at 1,876 ps, with the RAM and register-file macros as library cells and not counted:

| unit | cells per instance | plan budget per instance | instances | worst slack |
|---|---|---|---|---|
| gva_aes_ctr | 48,552 | 52,000 | 1 | +18 ps |
| gva_ghash | 18,382 | 18,000 | 1 | +32 ps |
| gva_rx_parse | 3,670 | 2,500 | 2 | +19 ps |
| gva_xlate | 5,820 | 2,000 | 2 | +23 ps |
| gva_tx_order | 4,793 | 4,500 | 2 | +12 ps |
| gva_read_dir (gva_np_track and gva_cpl_buf) | 11,584 | 6,000 | 2 | +33 ps |
| gva_svc, side E | 9,400 | 4,000 | 2 | +9 ps |
| gva_bridge as built (both sides, without the crypto cores) | 68,203 | | 1 | +45 ps |
| gva_bridge plus gva_aes_ctr plus gva_ghash | 135,137 | 130,000 (target) | | |

The slack figures are the synthesis tool's estimate of the layout. Units synthesized alone carry port buffers that disappear in the whole design, so their sum is larger than the whole. The layout (`make pnr`) has not been run.

## Known issues

| # | issue | reason or best figure |
|---|---|---|
| 1 | The sealed path is not built: gva_seal's sealing, the hold buffers, anti-replay, sealed reads, gva_keys and the key port. | Writes to sealed segments and the metadata aperture are dropped and counted as `SEALED_DROP`, sealed reads get UR, and `brg_kmgr_key_ready` stays low. The sealed-path rules are in the specification and its tests in the test plan. |
| 2 | gva_aes_ctr and gva_ghash are not connected to the bridge. | They are tested by their own testbenches only. |
| 3 | Area target missed: 135,137 cells for the bridge as built plus both crypto cores, against 130,000, before the sealed path is added. | Two rounds of area work were made (clock-gated register banks in rx_parse, xlate, tx_order and np_track; per-tag state of np_track moved into register files; svc settings stored per field). The largest overruns against the plan's budgets are gva_np_track, gva_svc and gva_xlate. |
| 4 | The sealed-throughput and sealed-read latency targets are not measured. | They need the sealed path. |
| 5 | Only 25 of the 30 mutants are drawn. | The shares of gva_keys (2) and of gva_seal's sealing logic (3) are drawn when those units' tests first pass. Two ghash mutants (M02, M03) are waived as equivalent, with the reasons in the table; the equivalence was argued from the RTL, because the equivalence checker did not finish on the whole multiplier. |
| 6 | The unbounded formal proofs are undecided after 1,200 s each, and the bounded checks reach only 10 and 14 cycles after reset. Only two of the five required proofs exist; the other three need the sealed path. | Formal and coverage join CI once every unit, the crypto cores included, runs at the top level. |
| 7 | Coverage has no exclusion list and no covergroups for the test plan's cover points yet, and `make coverage` is not part of CI. | The cover points are reached by named tests (see the test plan) but are not counted. |
| 8 | `make pnr` and the equivalence check of routed netlists have not been run. | They belong to a release. The plain timing report of gva_aes_ctr alone shows about -167 ps on one round, while the layout estimate shows +18 ps; the layout run decides. |
| 9 | The elaboration check warns that registers clocked through the clock-gate wrapper race with registers on the main clock (SV-258 in the synthesis tool's words). | The check treats the clock gate as a black box and cannot see its latch. Both simulators give the same results, and the warnings are not errors. |
| 10 | The shared age count of gva_np_track is exact only if the timeout sweep returns to an expired tag within three phases. | That holds unless the microsecond tick is set to every cycle and more than seven timeouts in a row are held back. Found by reading the RTL; no test covers it. |
| 11 | When the completion buffer holds a read's data but has not yet chosen its last piece, a completer link down ends that read with a Completer Abort instead of its data. | It is still exactly one final completion. |
| 12 | The same-cycle collision tests rely on both sides having equal register pipeline latency, so their pass may be partly coincidental. | Found while writing the testbench. |

## Documents

- `doc/interface.rst`: ports, streams, windows, request handling, ordering, registers and the rules of the sealed path
- `doc/design_review.rst`: faults found in the plan and the tests that cover them
- `doc/test_plan.rst`: the tests and what they check
- `doc/model_checking.rst`: the Murphi models
- `doc/formal.rst`: the formal proofs
- `doc/units/`: notes on each unit
