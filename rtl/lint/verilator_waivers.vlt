`verilator_config
// The package carries sizes for units that some builds leave out
lint_off -rule UNUSEDPARAM -file "*/gva_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/gva_seal_pkg.sv"
// A RAM narrower than its macro leaves the top read bits of the last column unused
lint_off -rule UNUSEDSIGNAL -file "*/gva_ram_*.sv" -match "*read_data*"
// The synchronizer chain takes the asynchronous reset and shifts in ones, by design
lint_off -rule SYNCASYNCNET -file "*/gva_reset_sync.sv"
