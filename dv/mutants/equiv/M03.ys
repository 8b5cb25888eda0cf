# M03: reset value of pipe_target_s1 in gva_ghash.
#
# pipe_target_s1 is read only while pipe_valid_s1 is set, and pipe_valid_s1 resets to 0 and is
# loaded at the same edge as pipe_target_s1.
#
# gva_ghash runs inside gva_ghash_equiv_top, whose clock toggles at every solver step. clk2fflogic
# models every register on that clock and on the clients' latch-gated chain clocks. The multiplier
# is read as a black box, as its RTL is the same in both designs: its outputs stay one free signal
# that both designs read, and its inputs are matched nets that the proof compares. An earlier
# equivalence run did not finish on the whole multiplier, which is why this row was waived on
# argument before.
#
# Gold has the RTL and gate the mutant copy. Every net of the same name is matched, apart from the
# blacklist below. equiv_make merges the registers whose inputs then agree, so the two designs share
# every register but the ones that the blacklisted nets feed.
#
# Induction: equiv_simple and equiv_induct show, over windows of up to four steps from any state,
# that every matched net agrees in a step when the matched nets agree in the steps before it.
# Base case: sat checks the first four steps from any state, matched nets included.
# Both together prove that every matched net, and so every port, agrees for ever.

read_verilog -formal {root}/dv/formal/gva_formal_clock.v
read_slang --top gva_ghash_equiv_top --blackboxed-module gva_ghash_mul {root}/rtl/ghash/gva_ghash_pkg.sv {root}/rtl/common/gva_clock_gate.sv {root}/rtl/ghash/gva_ghash_clmul.sv {root}/rtl/ghash/gva_ghash_mul.sv {root}/rtl/ghash/gva_ghash_client.sv {root}/rtl/ghash/gva_ghash.sv {equiv}/gva_ghash_equiv_top.sv
hierarchy -top gva_ghash_equiv_top
flatten
rename -top gold
design -stash gold
read_verilog -formal {root}/dv/formal/gva_formal_clock.v
read_slang --top gva_ghash_equiv_top --blackboxed-module gva_ghash_mul {root}/rtl/ghash/gva_ghash_pkg.sv {root}/rtl/common/gva_clock_gate.sv {root}/rtl/ghash/gva_ghash_clmul.sv {root}/rtl/ghash/gva_ghash_mul.sv {root}/rtl/ghash/gva_ghash_client.sv {mutant} {equiv}/gva_ghash_equiv_top.sv
hierarchy -top gva_ghash_equiv_top
flatten
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc
clk2fflogic
opt_clean

# Nets left unmatched
# BLACKLIST u_ghash.pipe_target_s1 u_ghash.g_client[0].u_client.pipe_client_target_s1
# BLACKLIST u_ghash.g_client[1].u_client.pipe_client_target_s1 u_ghash.g_client[2].u_client.pipe_client_target_s1
equiv_make -blacklist {blacklist} gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4 -ignore-unknown-cells
equiv_induct -seq 4 -ignore-unknown-cells
equiv_status -assert

# Base case
techmap -map {equiv}/equiv_assert.v t:$equiv
sat -seq 4 -prove-asserts -ignore_unknown_cells -verify
