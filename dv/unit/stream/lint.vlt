`verilator_config

// The streamer alone uses only part of the shared package
lint_off -rule UNUSEDPARAM -file "*ion_pkg.sv"
