rtl/common/gva_pkg.sv
rtl/common/gva_fifo.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_ram_sp.sv
rtl/common/gva_clock_gate.sv
-f rtl/aes/gva_aes_ctr.f
-f rtl/ghash/gva_ghash.f
-f rtl/gva_sim_models.f
rtl/seal/gva_seal_pkg.sv
rtl/seal/gva_seal_inbound_pkg.sv
rtl/seal/gva_seal_replay.sv
rtl/seal/gva_seal_inbound_table.sv
rtl/seal/gva_seal_inbound_intake.sv
rtl/seal/gva_seal_inbound_verify.sv
rtl/seal/gva_seal_inbound_release.sv
rtl/seal/gva_seal_inbound.sv
dv/sva/gva_seal_inbound_sva.sv
dv/sva/gva_seal_inbound_formal_sva.sv
dv/unit/seal_in/tb_gva_seal_inbound.sv
