rtl/ghash/gva_ghash_pkg.sv
rtl/ghash/gva_ghash_clmul.sv
rtl/ghash/gva_ghash_mul.sv
rtl/ghash/gva_ghash_client.sv
rtl/ghash/gva_ghash.sv
