rtl/common/gva_pkg.sv
rtl/seal/gva_seal_pkg.sv
rtl/common/gva_ram_sp.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_clock_gate.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_32x46.sv
-f rtl/aes/gva_aes_ctr.f
-f rtl/keys/gva_keys.f
dv/sva/gva_keys_sva.sv
dv/unit/keys/tb_gva_keys.sv
