[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 32
bmc: timeout 1800
cover: mode cover
cover: depth 32
cover: timeout 1800
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_verilog -formal gva_formal_clock.v
read_slang --top gva_read_dir_formal gva_pkg.sv gva_fifo.sv gva_clock_gate.sv gva_ram_1r1w_abstract.sv gva_ram_sp_abstract.sv gva_read_pkg.sv gva_np_split.sv gva_np_match.sv gva_np_request.sv gva_np_intake.sv gva_np_sweep.sv gva_np_tags.sv gva_np_seal_groups.sv gva_np_seal_walk.sv gva_np_select.sv gva_np_txo.sv gva_np_issue.sv gva_np_track.sv gva_cpl_buf.sv gva_read_dir.sv gva_read_dir_formal.sv
prep -top gva_read_dir_formal

[files]
gva_formal_clock.v
../../rtl/common/gva_pkg.sv
../../rtl/common/gva_fifo.sv
../../rtl/common/gva_clock_gate.sv
gva_ram_1r1w_abstract.sv
gva_ram_sp_abstract.sv
../../rtl/np_track/gva_read_pkg.sv
../../rtl/np_track/gva_np_split.sv
../../rtl/np_track/gva_np_match.sv
../../rtl/np_track/gva_np_request.sv
../../rtl/np_track/gva_np_intake.sv
../../rtl/np_track/gva_np_sweep.sv
../../rtl/np_track/gva_np_tags.sv
../../rtl/np_track/gva_np_seal_groups.sv
../../rtl/np_track/gva_np_seal_walk.sv
../../rtl/np_track/gva_np_select.sv
../../rtl/np_track/gva_np_txo.sv
../../rtl/np_track/gva_np_issue.sv
../../rtl/np_track/gva_np_track.sv
../../rtl/cpl_buf/gva_cpl_buf.sv
../../rtl/cpl_buf/gva_read_dir.sv
gva_read_dir_formal.sv
