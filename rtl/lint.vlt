`verilator_config

// Assertions are disabled by the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// Register file tiles are 64 bits wide, so the bits past Width of the last column are padding
lint_off -rule UNUSEDSIGNAL -file "*ion_ram_1r1w.sv" -match "*selected_read_data*"

// The package also holds register constants that only the testbenches and the header check use
lint_off -rule UNUSEDPARAM -file "*ion_pkg.sv"
