`verilator_config
// Count coverage of the design and the checkers only, not of the testbench code
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
