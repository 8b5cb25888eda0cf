rtl/common/gva_pkg.sv
rtl/common/gva_copy_pkg.sv
rtl/common/gva_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/seal/gva_seal_pkg.sv
-f rtl/copy/gva_copy.f
dv/sva/gva_copy_sva.sv
dv/sva/gva_copy_proof_sva.sv
dv/unit/copy/tb_gva_copy.sv
