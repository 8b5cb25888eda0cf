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

# Port budgets
# The controllers register both sides of every stream with registers like the library's
# DFFHQNx1, so each input is driven by one and each output loads the data pin of one (0.62 fF
# at the fast corner, 0.52 fF at the slow one). The maximum delays are budgets of 30 % of the
# period. The minimum input delay is that register's clock-to-output at the fast corner (32.2 ps
# from CLK to QN at its smallest tabulated load), which the driving cell extends by the delay of
# the port's own load. It is used at the slow corner too, where the register takes 69 ps, so the
# input hold checks are pessimistic there. The minimum output delay is minus that register's
# largest hold time for data and clock transitions up to 80 ps at either corner (29.3 ps at the
# slow corner), so an output must stay steady 30 ps past the edge.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set controller_clock_to_output 32
set controller_hold 30
set controller_data_load 0.62
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -from_pin CLK -pin QN $data_inputs
set_load $controller_data_load [all_outputs]
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk_ports $data_inputs
set_input_delay -min $controller_clock_to_output -clock clk_ports $data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk_ports [all_outputs]
set_output_delay -min [expr {-$controller_hold}] -clock clk_ports [all_outputs]

# Clock gates
# Gated clocks come from the clock-gate wrapper (latch and AND gate) and from the library clock
# gates that synthesis puts in front of enable banks, so the check is set for the whole design.
# The latch output must be steady from before the clock rises until it falls.
set_clock_gating_check -setup 20 -hold 10

# Timing exceptions
# None. Every input, the reset included, is timed with the port budgets above. In each unit the
# reset input comes from the register of the reset synchronizer, so it is timed for recovery and
# removal at every register. In gva_bridge and gva_bridge_glue it reaches only the synchronizer.
