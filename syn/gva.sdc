# Guava-NTB timing constraints

# Clock of 533 MHz
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: the controllers register both sides of every stream
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk $data_inputs
set_input_delay -min [expr {0.05 * $clock_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.05 * $clock_period}] -clock clk [all_outputs]

# Reset is asynchronous and unbuffered before placement
set_false_path -from [get_ports rst_n]
