rtl/keys/gva_keys.sv
