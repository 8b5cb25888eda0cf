# M80: reset value of update_cleared_q in gva_svc_counters, proved equivalent with yosys's
# equivalence passes on both register service sides, whose counter views reach each other as in
# gva_bridge and reach nothing else.
#
# Gold has the RTL and gate the mutant copy. Every net of the same name is matched, apart from the
# blacklist: update_cleared_q, which the mutant changes, and the nets that carry the counter value
# of the cycle after reset, when the view is not valid. Those stay two nets, one per design, so the
# proof must show that no matched net ever depends on where they differ.
#
# equiv_make merges the registers whose inputs then agree, so the two designs share every register
# but update_cleared_q and view_count_q.
#
# Induction: equiv_simple and equiv_induct show, over windows of up to three steps from any state,
# that every matched net agrees in a step when the matched nets agree in the steps before it.
# Base case: sat checks the first three steps (below).
# Both together prove that every matched net, and so every port of both sides, agrees for ever.

read_slang --top gva_svc_pair_equiv {root}/rtl/common/gva_pkg.sv {root}/rtl/common/gva_copy_pkg.sv {root}/rtl/seal/gva_seal_pkg.sv {root}/rtl/svc/gva_svc_pkg.sv {equiv}/gva_ram_1r1w_equiv.sv {root}/rtl/common/gva_fifo_ram.sv {equiv}/gva_svc_gated_reg_equiv.sv {root}/rtl/svc/gva_svc_regs.sv {root}/rtl/svc/gva_svc_words.sv {root}/rtl/svc/gva_svc_ctrl.sv {root}/rtl/svc/gva_svc_irq.sv {root}/rtl/svc/gva_svc_sec.sv {root}/rtl/svc/gva_svc_cpl.sv {root}/rtl/svc/gva_svc.sv {equiv}/gva_svc_pair_equiv.sv {root}/rtl/svc/gva_svc_counters.sv
hierarchy -top gva_svc_pair_equiv
rename -top gold
design -stash gold
read_slang --top gva_svc_pair_equiv {root}/rtl/common/gva_pkg.sv {root}/rtl/common/gva_copy_pkg.sv {root}/rtl/seal/gva_seal_pkg.sv {root}/rtl/svc/gva_svc_pkg.sv {equiv}/gva_ram_1r1w_equiv.sv {root}/rtl/common/gva_fifo_ram.sv {equiv}/gva_svc_gated_reg_equiv.sv {root}/rtl/svc/gva_svc_regs.sv {root}/rtl/svc/gva_svc_words.sv {root}/rtl/svc/gva_svc_ctrl.sv {root}/rtl/svc/gva_svc_irq.sv {root}/rtl/svc/gva_svc_sec.sv {root}/rtl/svc/gva_svc_cpl.sv {root}/rtl/svc/gva_svc.sv {equiv}/gva_svc_pair_equiv.sv {mutant}
hierarchy -top gva_svc_pair_equiv
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc
memory_map
async2sync
opt_clean

# Nets left unmatched
# BLACKLIST u_enclave.u_counters.update_cleared_q u_host.u_counters.update_cleared_q
# BLACKLIST u_enclave.u_counters.update_count u_host.u_counters.update_count
# BLACKLIST u_enclave.u_counters.u_store.write_data u_host.u_counters.u_store.write_data
# BLACKLIST u_enclave.u_counters.view_count_q u_host.u_counters.view_count_q
# BLACKLIST u_enclave.u_counters.view_sum u_host.u_counters.view_sum
# BLACKLIST u_enclave.u_counters.counter_view u_host.u_counters.counter_view
# BLACKLIST u_enclave.counter_view u_host.counter_view enclave_view host_view
# BLACKLIST u_enclave.svc_peer_counter_view u_host.svc_peer_counter_view
# BLACKLIST u_enclave.peer_svc_counter_view u_host.peer_svc_counter_view
# BLACKLIST u_enclave.view_read u_host.view_read
# BLACKLIST u_enclave.local_capture_data u_host.local_capture_data
# BLACKLIST u_enclave.step_capture_data u_host.step_capture_data
# BLACKLIST u_enclave.u_step_data.d u_host.u_step_data.d
equiv_make -blacklist {blacklist} gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 3
equiv_status -assert

# Base case: sat checks the first three steps from any state in which the unmatched registers
# start equal to their partners, as the RTL and the mutant share their state until the first reset.
# equiv_make has merged the other registers, whose inputs agree, into one.
techmap -map {equiv}/equiv_assert.v t:$equiv
sat -seq 3 -prove-asserts -verify -set-at 1 \u_enclave.u_counters.update_cleared_q_gold \u_enclave.u_counters.update_cleared_q_gate -set-at 1 \u_host.u_counters.update_cleared_q_gold \u_host.u_counters.update_cleared_q_gate -set-at 1 \u_enclave.u_counters.view_count_q_gold \u_enclave.u_counters.view_count_q_gate -set-at 1 \u_host.u_counters.view_count_q_gold \u_host.u_counters.view_count_q_gate
