[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
prove: timeout 1200
bmc: mode bmc
bmc: depth 27
bmc: timeout 1800
cover: mode cover
cover: depth 27
cover: timeout 1800
multiclock on

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_verilog -formal gva_formal_clock.v
read_slang --top gva_tx_order_formal gva_pkg.sv gva_fifo.sv gva_clock_gate.sv gva_ram_1r1w_abstract.sv gva_tx_order_pkg.sv gva_tx_order_posted.sv gva_tx_order_np.sv gva_tx_order.sv gva_tx_order_formal.sv
prep -top gva_tx_order_formal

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
gva_tx_order_formal.sv
