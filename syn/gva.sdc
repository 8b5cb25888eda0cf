# Guava-NTB timing constraints

# Clock of 533 MHz
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# Clock of the controllers' registers at the ports
# The port delays refer to this virtual clock. During layout its latency follows the arrival of
# clk at the bridge's registers, because the controllers sit behind a clock tree like the bridge's.
# Against the ideal port clock, every input would need the whole tree's delay in hold padding.
create_clock -name clk_ports -period $clock_period

# Clock margins
# Hold is checked against the same edge, so jitter drops out of it and only the clock tree's
# variation is left. The hold margin is therefore smaller than the setup margin.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_ports}]

# Port budgets: the controllers register both sides of every stream
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk_ports $data_inputs
set_input_delay -min [expr {0.05 * $clock_period}] -clock clk_ports $data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk_ports [all_outputs]
set_output_delay -min [expr {0.05 * $clock_period}] -clock clk_ports [all_outputs]

# Clock gates
# Gated clocks come from the clock-gate wrapper (latch and AND gate) and from the library clock
# gates that synthesis puts in front of enable banks, so the check is set for the whole design.
# The latch output must be steady from before the clock rises until it falls.
set_clock_gating_check -setup 20 -hold 10

# Timing exceptions
# The reset input feeds only the reset synchronizer, whose first stage may go metastable by
# design. The synchronized reset that leaves it is timed for recovery and removal.
set_false_path -from [get_ports rst_n]
