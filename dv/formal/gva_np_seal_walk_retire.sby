[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 8
prove: timeout 300
bmc: mode bmc
bmc: depth 60
bmc: timeout 600
cover: mode cover
cover: depth 40
cover: timeout 900
multiclock on

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_verilog -formal gva_formal_clock.v
read_slang --top gva_np_seal_walk_retire_formal gva_pkg.sv gva_clock_gate.sv gva_ram_1r1w_abstract.sv gva_read_pkg.sv gva_np_seal_groups.sv gva_np_seal_walk.sv gva_np_seal_walk_retire_formal.sv
prep -top gva_np_seal_walk_retire_formal

[files]
gva_formal_clock.v
../../rtl/common/gva_pkg.sv
../../rtl/common/gva_clock_gate.sv
gva_ram_1r1w_abstract.sv
../../rtl/np_track/gva_read_pkg.sv
../../rtl/np_track/gva_np_seal_groups.sv
../../rtl/np_track/gva_np_seal_walk.sv
gva_np_seal_walk_retire_formal.sv
