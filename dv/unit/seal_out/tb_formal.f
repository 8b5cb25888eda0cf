-f dv/unit/seal_out/tb.f
dv/unit/seal_out/tb_gva_seal_outbound_formal.sv
