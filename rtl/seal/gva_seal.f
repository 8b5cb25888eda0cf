rtl/seal/gva_seal_outbound.sv
rtl/seal/gva_seal_inbound.sv
