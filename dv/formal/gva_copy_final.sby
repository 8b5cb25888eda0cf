[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
bmc: timeout 1800
cover: mode cover
cover: depth 40
cover: timeout 1800
multiclock on

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_verilog -formal gva_formal_clock.v
read_slang --top gva_copy_final_formal gva_pkg.sv gva_seal_pkg.sv gva_copy_pkg.sv gva_ram_1r1w_abstract.sv gva_copy_regs.sv gva_copy_slots.sv gva_copy_ring.sv gva_copy_issue.sv gva_copy_spill.sv gva_copy_fill.sv gva_copy.sv gva_copy_final_formal.sv
prep -top gva_copy_final_formal

[files]
gva_formal_clock.v
../../rtl/common/gva_pkg.sv
../../rtl/seal/gva_seal_pkg.sv
../../rtl/common/gva_copy_pkg.sv
gva_ram_1r1w_abstract.sv
../../rtl/copy/gva_copy_regs.sv
../../rtl/copy/gva_copy_slots.sv
../../rtl/copy/gva_copy_ring.sv
../../rtl/copy/gva_copy_issue.sv
../../rtl/copy/gva_copy_spill.sv
../../rtl/copy/gva_copy_fill.sv
../../rtl/copy/gva_copy.sv
gva_copy_final_formal.sv
