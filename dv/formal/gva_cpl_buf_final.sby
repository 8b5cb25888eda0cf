[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 8
prove: timeout 300
bmc: mode bmc
bmc: depth 32
bmc: timeout 600
cover: mode cover
cover: depth 48
cover: timeout 600
multiclock on

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_verilog -formal gva_formal_clock.v
read_slang --top gva_cpl_buf_final_formal gva_pkg.sv gva_clock_gate.sv gva_ram_1r1w_abstract.sv gva_ram_sp_abstract.sv gva_read_pkg.sv gva_cpl_buf.sv gva_cpl_buf_final_formal.sv
prep -top gva_cpl_buf_final_formal

[files]
gva_formal_clock.v
../../rtl/common/gva_pkg.sv
../../rtl/common/gva_clock_gate.sv
gva_ram_1r1w_abstract.sv
gva_ram_sp_abstract.sv
../../rtl/np_track/gva_read_pkg.sv
../../rtl/cpl_buf/gva_cpl_buf.sv
gva_cpl_buf_final_formal.sv
