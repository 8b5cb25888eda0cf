# M110: held_index compared with NUM_TAGS by <= in gva_np_tags, read with sealed reads at 32 tags

[gold]
read_slang --top gva_np_tags -G SEALED_READS=1 {root}/rtl/common/gva_pkg.sv {root}/rtl/np_track/gva_read_pkg.sv {root}/dv/mutants/equiv/gva_ram_1r1w_equiv.sv {root}/rtl/common/gva_clock_gate.sv {root}/rtl/np_track/gva_np_sweep.sv {root}/rtl/np_track/gva_np_tags.sv
prep -top gva_np_tags
opt_clean

[gate]
read_slang --top gva_np_tags -G SEALED_READS=1 {root}/rtl/common/gva_pkg.sv {root}/rtl/np_track/gva_read_pkg.sv {root}/dv/mutants/equiv/gva_ram_1r1w_equiv.sv {root}/rtl/common/gva_clock_gate.sv {root}/rtl/np_track/gva_np_sweep.sv {mutant}
prep -top gva_np_tags
opt_clean

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
