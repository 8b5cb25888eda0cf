rtl/common/gva_pkg.sv
rtl/common/gva_copy_pkg.sv
rtl/common/gva_clock_gate.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_fifo_ram.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/seal/gva_seal_pkg.sv
-f rtl/svc/gva_svc.f
dv/sva/gva_fifo_ram_sva.sv
dv/sva/gva_svc_sva.sv
dv/unit/svc/tb_gva_svc.sv
