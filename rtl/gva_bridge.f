rtl/common/gva_pkg.sv
rtl/common/gva_copy_pkg.sv
rtl/common/gva_fifo.sv
rtl/common/gva_fifo_ram.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_ram_sp.sv
rtl/common/gva_reset_sync.sv
rtl/common/gva_clock_gate.sv
-f rtl/rx_parse/gva_rx_parse.f
-f rtl/xlate/gva_xlate.f
-f rtl/aes/gva_aes_ctr.f
-f rtl/ghash/gva_ghash.f
-f rtl/np_track/gva_np_track.f
-f rtl/seal/gva_seal.f
-f rtl/keys/gva_keys.f
-f rtl/cpl_buf/gva_cpl_buf.f
-f rtl/tx_order/gva_tx_order.f
-f rtl/svc/gva_svc.f
-f rtl/copy/gva_copy.f
rtl/top/gva_bridge_glue.sv
rtl/top/gva_bridge.sv
