rtl/common/gva_pkg.sv
rtl/common/gva_ram_1r1w.sv
rtl/common/gva_clock_gate.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/seal/gva_seal_pkg.sv
rtl/seal/gva_seal_ctx_counts.sv
rtl/seal/gva_seal_ctx.sv
dv/sva/gva_seal_ctx_sva.sv
dv/unit/seal_ctx/tb_gva_seal_ctx.sv
