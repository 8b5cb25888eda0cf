-f rtl/gva_bridge.f
-f rtl/gva_sim_models.f
dv/sva/gva_cpl_buf_sva.sv
dv/sva/gva_np_track_sva.sv
dv/sva/gva_rx_parse_sva.sv
dv/sva/gva_keys_sva.sv
dv/sva/gva_seal_ctx_sva.sv
dv/sva/gva_seal_inbound_sva.sv
dv/sva/gva_seal_inbound_formal_sva.sv
dv/sva/gva_seal_outbound_sva.sv
dv/sva/gva_svc_sva.sv
dv/sva/gva_fifo_ram_sva.sv
dv/sva/gva_tx_order_sva.sv
dv/sva/gva_tx_order_order_sva.sv
dv/sva/gva_xlate_sva.sv
dv/sva/gva_read_dir_final_sva.sv
dv/sva/gva_bridge_cover.sv
dv/sva/gva_seal_read_sva.sv
dv/sva/gva_ghash_sva.sv
dv/sva/gva_aes_ctr_sva.sv
dv/sva/gva_copy_sva.sv
dv/sva/gva_copy_proof_sva.sv
+incdir+dv/tb
dv/tb/gva_tb_pkg.sv
dv/tb/tb_gva_bridge_formal_sizes.sv
