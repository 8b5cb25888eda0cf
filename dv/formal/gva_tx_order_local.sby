[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
bmc: timeout 900
cover: mode cover
cover: depth 28
cover: timeout 900
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_verilog -formal gva_formal_clock.v
read_slang --top gva_tx_order_local_formal gva_pkg.sv gva_fifo.sv gva_clock_gate.sv gva_ram_1r1w_abstract.sv gva_tx_order_pkg.sv gva_tx_order_posted.sv gva_tx_order_np.sv gva_tx_order.sv gva_tx_order_local_formal.sv
prep -top gva_tx_order_local_formal

[files]
gva_formal_clock.v
../../rtl/common/gva_pkg.sv
../../rtl/common/gva_fifo.sv
../../rtl/common/gva_clock_gate.sv
gva_ram_1r1w_abstract.sv
../../rtl/tx_order/gva_tx_order_pkg.sv
../../rtl/tx_order/gva_tx_order_posted.sv
../../rtl/tx_order/gva_tx_order_np.sv
../../rtl/tx_order/gva_tx_order.sv
gva_tx_order_local_formal.sv
