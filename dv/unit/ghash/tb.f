rtl/common/gva_clock_gate.sv
-f rtl/ghash/gva_ghash.f
dv/sva/gva_ghash_sva.sv
dv/unit/ghash/tb_gva_ghash.sv
