[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
prove: timeout 300
bmc: mode bmc
bmc: depth 100
bmc: timeout 600
cover: mode cover
cover: depth 96
cover: timeout 900
multiclock on

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_verilog -formal gva_formal_clock.v
~cover: read_slang --top gva_seal_inbound_release_formal gva_pkg.sv gva_fifo.sv gva_clock_gate.sv gva_ram_1r1w_abstract.sv gva_ram_sp_abstract.sv gva_aes_pkg.sv gva_ghash_pkg.sv gva_seal_pkg.sv gva_seal_inbound_pkg.sv gva_seal_replay.sv gva_seal_inbound_table.sv gva_seal_inbound_intake.sv gva_seal_inbound_verify.sv gva_seal_inbound_release.sv gva_seal_inbound.sv gva_seal_inbound_release_formal.sv
cover: read_slang -D GUIDE_COVER --top gva_seal_inbound_release_formal gva_pkg.sv gva_fifo.sv gva_clock_gate.sv gva_ram_1r1w_abstract.sv gva_ram_sp_abstract.sv gva_aes_pkg.sv gva_ghash_pkg.sv gva_seal_pkg.sv gva_seal_inbound_pkg.sv gva_seal_replay.sv gva_seal_inbound_table.sv gva_seal_inbound_intake.sv gva_seal_inbound_verify.sv gva_seal_inbound_release.sv gva_seal_inbound.sv gva_seal_inbound_release_formal.sv
prep -top gva_seal_inbound_release_formal

[files]
gva_formal_clock.v
../../rtl/common/gva_pkg.sv
../../rtl/common/gva_fifo.sv
../../rtl/common/gva_clock_gate.sv
gva_ram_1r1w_abstract.sv
gva_ram_sp_abstract.sv
../../rtl/aes/gva_aes_pkg.sv
../../rtl/ghash/gva_ghash_pkg.sv
../../rtl/seal/gva_seal_pkg.sv
../../rtl/seal/gva_seal_inbound_pkg.sv
../../rtl/seal/gva_seal_replay.sv
../../rtl/seal/gva_seal_inbound_table.sv
../../rtl/seal/gva_seal_inbound_intake.sv
../../rtl/seal/gva_seal_inbound_verify.sv
../../rtl/seal/gva_seal_inbound_release.sv
../../rtl/seal/gva_seal_inbound.sv
gva_seal_inbound_release_formal.sv
