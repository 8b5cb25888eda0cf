rtl/common/gva_pkg.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_clock_gate.sv
rtl/macros/fakeregfile_64x64.sv
-f rtl/xlate/gva_xlate.f
dv/sva/gva_xlate_sva.sv
dv/unit/rx_xlate/tb_gva_xlate_aperture.sv
