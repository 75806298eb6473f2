`verilator_config

// Assertions are disabled by the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// Register file tiles are 64 bits wide, so the bits past Width of the last column are padding
lint_off -rule UNUSEDSIGNAL -file "*ion_ram_1r1w.sv" -match "*selected_read_data*"

// The package also holds register constants that only the testbenches and the header check use
lint_off -rule UNUSEDPARAM -file "*ion_pkg.sv"

// The PQ engine's abort pulse is named after the ring operation, and Verilator prefixes every
// generated C++ name, so the word does not clash
lint_off -rule SYMRSVDWORD -file "*ion_pq_*.sv" -match "*abort*"

// The PQ package also holds register constants that only the testbenches and the header check use
lint_off -rule UNUSEDPARAM -file "*ion_pq_pkg.sv"

// The top-k list takes its order width as a parameter, so that proofs can run it narrower, and
// the package value it hides is the default
lint_off -rule VARHIDDEN -file "*ion_pq_topk_list.sv" -match "*OrderWidth*"
