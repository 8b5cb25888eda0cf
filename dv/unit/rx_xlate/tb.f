rtl/common/gva_pkg.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_fifo_ram.sv
rtl/common/gva_clock_gate.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
-f rtl/rx_parse/gva_rx_parse.f
-f rtl/xlate/gva_xlate.f
dv/sva/gva_fifo_ram_sva.sv
dv/sva/gva_rx_parse_sva.sv
dv/sva/gva_xlate_sva.sv
dv/unit/rx_xlate/tb_gva_rx_xlate.sv
