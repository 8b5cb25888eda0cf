rtl/common/gva_pkg.sv
rtl/common/gva_fifo.sv
rtl/common/gva_clock_gate.sv
rtl/common/gva_ram_sp.sv
rtl/common/gva_ram_1r1w.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
-f rtl/np_track/gva_np_track.f
-f rtl/cpl_buf/gva_cpl_buf.f
dv/sva/gva_np_track_sva.sv
dv/sva/gva_np_seal_walk_sva.sv
dv/sva/gva_cpl_buf_sva.sv
dv/sva/gva_read_dir_final_sva.sv
dv/sva/gva_np_request_final_sva.sv
dv/sva/gva_cpl_buf_final_sva.sv
dv/sva/gva_np_tags_final_sva.sv
+incdir+dv/unit/cpl_buf
dv/unit/cpl_buf/tb_gva_read_dir_sealed.sv
