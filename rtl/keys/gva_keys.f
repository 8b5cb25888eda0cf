rtl/keys/gva_keys_pkg.sv
rtl/keys/gva_keys_holds.sv
rtl/keys/gva_keys_loader.sv
rtl/keys/gva_keys_grace.sv
rtl/keys/gva_keys_registers.sv
rtl/keys/gva_keys_lookup.sv
rtl/keys/gva_keys.sv
