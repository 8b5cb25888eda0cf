-f dv/unit/seal_ctx/tb.f
dv/unit/seal_ctx/tb_gva_seal_ctx_formal.sv
