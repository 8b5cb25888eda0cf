[gold]
read_slang --top gva_seal_read_hash {root}/rtl/common/gva_pkg.sv {root}/rtl/aes/gva_aes_pkg.sv {root}/rtl/seal/gva_seal_pkg.sv {root}/rtl/np_track/gva_read_pkg.sv {root}/rtl/ghash/gva_ghash_pkg.sv {root}/dv/mutants/equiv/gva_ram_1r1w_equiv.sv {root}/dv/mutants/equiv/gva_ram_sp_equiv.sv {root}/rtl/seal/gva_seal_read_hash.sv
prep -top gva_seal_read_hash
memory_map gva_seal_read_hash/prep_tag_q
opt_clean

[gate]
read_slang --top gva_seal_read_hash {root}/rtl/common/gva_pkg.sv {root}/rtl/aes/gva_aes_pkg.sv {root}/rtl/seal/gva_seal_pkg.sv {root}/rtl/np_track/gva_read_pkg.sv {root}/rtl/ghash/gva_ghash_pkg.sv {root}/dv/mutants/equiv/gva_ram_1r1w_equiv.sv {root}/dv/mutants/equiv/gva_ram_sp_equiv.sv {mutant}
prep -top gva_seal_read_hash
memory_map gva_seal_read_hash/prep_tag_q
opt_clean

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
