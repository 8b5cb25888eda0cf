# Guava-NTB

Guava-NTB is a PCIe Gen4 x4 non-transparent bridge for a secure enclave appliance. It sits between an enclave-facing and a host-facing endpoint controller, forwards plain traffic through translated windows, and will seal the traffic of sealed windows with AES-256-GCM. It is hand-written SystemVerilog for ASAP7 at 533 MHz.

```
            side E (enclave)                                 side H (host)
  E RX ──> rx_parse ─> xlate ─> seal outbound ─> tx_order(H) ──> H TX
                │                                    ▲
                ├─ NP ─> np_track + cpl_buf (outbound reads) ─┘ NP
                └─ BAR0 ─> svc(E)            completions <── H RX
  E TX <── tx_order(E) <─ seal inbound <─ xlate <─ rx_parse <── H RX
                ▲  ▲                                  │
                │  └─ cpl_buf + np_track (inbound reads) <─ NP
                └─ register and UR completions    BAR0 ─> svc(H)

       gva_aes_ctr and gva_ghash: crypto cores, built and tested alone
```

## Features that work

See [Known issues](#known-issues) for what is not built yet.

## Using it

| command | what it does |
|---|---|
| `make check` | the CI run: tool check, lint, elaboration check, mutants and tests |
| `make test` | vectors cross-checked with OpenSSL, then every unit and top-level test |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | whole-design elaboration that refuses latches, loops, undriven and multiply driven nets |
| `make synth` | synthesis of each unit and the whole design at the ASAP7 slow corner |
| `make model` | Murphi models of the ordering protocol and the inbound record pipeline (needs the Debian package rumur) |
| `make mutants` | the planted-fault table, each mutant run on a copy against its test |

The test command is `make check`. The tools that run each step are listed in `tools/README.rst`.

## Measured results

## Known issues

## Documents

- `doc/interface.rst`: ports, streams, windows, request handling, ordering and registers
- `doc/design_review.rst`: faults found in the plan and the tests that cover them
- `doc/test_plan.rst`: the tests and what they check
- `doc/model_checking.rst`: the Murphi models
- `doc/units/`: notes on each unit
- `sw/include/gva_regs.h`: register header for software
