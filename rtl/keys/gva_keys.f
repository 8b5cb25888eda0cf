rtl/keys/gva_keys_loader.sv
rtl/keys/gva_keys.sv
