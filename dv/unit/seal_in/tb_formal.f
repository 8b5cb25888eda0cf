-f dv/unit/seal_in/tb.f
dv/unit/seal_in/tb_gva_seal_inbound_formal.sv
