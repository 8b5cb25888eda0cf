[gold]
read_slang --top gva_keys_lookup {root}/rtl/common/gva_pkg.sv {root}/rtl/aes/gva_aes_pkg.sv {root}/rtl/seal/gva_seal_pkg.sv {root}/rtl/keys/gva_keys_pkg.sv {root}/dv/mutants/equiv/gva_ram_1r1w_equiv.sv {root}/dv/mutants/equiv/gva_ram_sp_equiv.sv {root}/rtl/keys/gva_keys_lookup.sv
prep -top gva_keys_lookup
opt_clean

[gate]
read_slang --top gva_keys_lookup {root}/rtl/common/gva_pkg.sv {root}/rtl/aes/gva_aes_pkg.sv {root}/rtl/seal/gva_seal_pkg.sv {root}/rtl/keys/gva_keys_pkg.sv {root}/dv/mutants/equiv/gva_ram_1r1w_equiv.sv {root}/dv/mutants/equiv/gva_ram_sp_equiv.sv {mutant}
prep -top gva_keys_lookup
opt_clean

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
