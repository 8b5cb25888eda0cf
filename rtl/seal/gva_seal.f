rtl/seal/gva_seal_pass.sv
