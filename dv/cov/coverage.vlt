`verilator_config

// Count lines and branches of the design and of the cover points only, to keep the build small
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/top/ion_tb_*"
coverage_off -file "*dv/top/ion_env_pkg.sv"
coverage_off -file "*dv/top/tb_ion_*"
