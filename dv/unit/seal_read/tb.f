rtl/common/gva_pkg.sv
rtl/common/gva_copy_pkg.sv
rtl/common/gva_fifo.sv
rtl/common/gva_fifo_ram.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_ram_sp.sv
rtl/common/gva_reset_sync.sv
rtl/common/gva_clock_gate.sv
-f rtl/aes/gva_aes_ctr.f
-f rtl/ghash/gva_ghash.f
rtl/np_track/gva_read_pkg.sv
-f rtl/seal/gva_seal.f
-f rtl/keys/gva_keys.f
-f rtl/gva_sim_models.f
dv/sva/gva_ghash_sva.sv
dv/sva/gva_keys_sva.sv
dv/sva/gva_seal_ctx_sva.sv
dv/sva/gva_seal_read_sva.sv
dv/sva/gva_fifo_ram_sva.sv
+incdir+dv/tb
dv/unit/seal_read/tb_gva_seal_read.sv
