rtl/keys/gva_keys_holds.sv
rtl/keys/gva_keys_loader.sv
rtl/keys/gva_keys.sv
