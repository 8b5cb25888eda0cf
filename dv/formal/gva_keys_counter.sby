[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
prove: timeout 120
bmc: mode bmc
bmc: depth 32
bmc: timeout 600
cover: mode cover
cover: depth 120
cover: timeout 1800
multiclock on

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_verilog -formal gva_formal_clock.v
~cover: read_slang --top gva_keys_counter_formal gva_pkg.sv gva_clock_gate.sv gva_ram_1r1w_watched.sv gva_ram_sp_free.sv gva_aes_pkg.sv gva_seal_pkg.sv gva_keys_pkg.sv gva_keys_holds.sv gva_keys_loader.sv gva_keys_grace.sv gva_keys_registers.sv gva_keys_lookup.sv gva_keys.sv gva_keys_counter_formal.sv
cover: read_slang -D GUIDE_COVER --top gva_keys_counter_formal gva_pkg.sv gva_clock_gate.sv gva_ram_1r1w_watched.sv gva_ram_sp_free.sv gva_aes_pkg.sv gva_seal_pkg.sv gva_keys_pkg.sv gva_keys_holds.sv gva_keys_loader.sv gva_keys_grace.sv gva_keys_registers.sv gva_keys_lookup.sv gva_keys.sv gva_keys_counter_formal.sv
prep -top gva_keys_counter_formal

[files]
gva_formal_clock.v
../../rtl/common/gva_pkg.sv
../../rtl/common/gva_clock_gate.sv
gva_ram_1r1w_watched.sv
gva_ram_sp_free.sv
../../rtl/aes/gva_aes_pkg.sv
../../rtl/seal/gva_seal_pkg.sv
../../rtl/keys/gva_keys_pkg.sv
../../rtl/keys/gva_keys_holds.sv
../../rtl/keys/gva_keys_loader.sv
../../rtl/keys/gva_keys_grace.sv
../../rtl/keys/gva_keys_registers.sv
../../rtl/keys/gva_keys_lookup.sv
../../rtl/keys/gva_keys.sv
gva_keys_counter_formal.sv
