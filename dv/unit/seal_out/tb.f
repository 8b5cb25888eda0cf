rtl/common/gva_pkg.sv
rtl/common/gva_copy_pkg.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_clock_gate.sv
rtl/seal/gva_seal_pkg.sv
-f rtl/aes/gva_aes_ctr.f
-f rtl/ghash/gva_ghash.f
-f rtl/gva_sim_models.f
rtl/seal/gva_seal_outbound_pkg.sv
rtl/seal/gva_seal_outbound_queue.sv
rtl/seal/gva_seal_outbound_events.sv
rtl/seal/gva_seal_outbound_decide.sv
rtl/seal/gva_seal_outbound_emit.sv
rtl/seal/gva_seal_outbound.sv
dv/sva/gva_aes_ctr_sva.sv
dv/sva/gva_ghash_sva.sv
dv/sva/gva_seal_outbound_sva.sv
dv/unit/seal_out/tb_gva_seal_outbound.sv
