rtl/common/gva_pkg.sv
rtl/common/gva_fifo.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_clock_gate.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_128x64.sv
rtl/tx_order/gva_tx_order_pkg.sv
rtl/tx_order/gva_tx_order_posted.sv
rtl/tx_order/gva_tx_order_np.sv
rtl/tx_order/gva_tx_order.sv
dv/sva/gva_tx_order_sva.sv
dv/sva/gva_tx_order_order_sva.sv
dv/unit/tx_order/tb_gva_tx_order.sv
