rtl/aes/gva_aes_pkg.sv
rtl/aes/gva_aes_sbox.sv
rtl/aes/gva_aes_round.sv
rtl/aes/gva_aes_key_step.sv
rtl/aes/gva_aes_ctr.sv
