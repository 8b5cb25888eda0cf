`verilator_config
// The package carries sizes for units that some builds leave out
lint_off -rule UNUSEDPARAM -file "*/gva_pkg.sv"
