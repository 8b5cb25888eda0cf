rtl/tx_order/gva_tx_order_pkg.sv
rtl/tx_order/gva_tx_order_posted.sv
rtl/tx_order/gva_tx_order_np.sv
rtl/tx_order/gva_tx_order.sv
