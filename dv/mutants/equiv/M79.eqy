# M79: reset value of fetch_even_q in gva_seal_inbound_release.
# fetch_even_q picks the half of a buffer word that goes into the plaintext queue, and the queue
# takes the word only while fetch_pending_q is set, which is loaded from fetch_fire at the same edge
# as fetch_even_q. So the two registers, the word they form and the queue's write port stay
# unmatched, and the queue's words are mapped to registers that the proof compares.

[gold]
read_slang --top gva_seal_inbound_release {root}/rtl/common/gva_pkg.sv {root}/rtl/aes/gva_aes_pkg.sv {root}/rtl/ghash/gva_ghash_pkg.sv {root}/rtl/seal/gva_seal_pkg.sv {root}/rtl/seal/gva_seal_inbound_pkg.sv {root}/rtl/common/gva_fifo.sv {root}/dv/mutants/equiv/gva_ram_1r1w_equiv.sv {root}/dv/mutants/equiv/gva_ram_sp_equiv.sv {root}/rtl/seal/gva_seal_inbound_release.sv
prep -top gva_seal_inbound_release
memory_map gva_seal_inbound_release/u_plain.memory
opt_clean

[gate]
read_slang --top gva_seal_inbound_release {root}/rtl/common/gva_pkg.sv {root}/rtl/aes/gva_aes_pkg.sv {root}/rtl/ghash/gva_ghash_pkg.sv {root}/rtl/seal/gva_seal_pkg.sv {root}/rtl/seal/gva_seal_inbound_pkg.sv {root}/rtl/common/gva_fifo.sv {root}/dv/mutants/equiv/gva_ram_1r1w_equiv.sv {root}/dv/mutants/equiv/gva_ram_sp_equiv.sv {mutant}
prep -top gva_seal_inbound_release
memory_map gva_seal_inbound_release/u_plain.memory
opt_clean

[match gva_seal_inbound_release]
gold-nomatch fetch_even_q
gate-nomatch fetch_even_q
gold-nomatch fetch_pending_q
gate-nomatch fetch_pending_q
gold-nomatch cipher_beat
gate-nomatch cipher_beat
gold-nomatch plain_push
gate-nomatch plain_push
gold-nomatch u_plain.write_data
gate-nomatch u_plain.write_data
gold-nomatch u_plain.write_enable
gate-nomatch u_plain.write_enable

[strategy sat]
use sat
depth 2
