# PQ retrieval engine timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 libraries.

# Engine and AXI clock, 575 MHz
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Setup margin for the clock tree
# Placement adds clock skew and wire delay that synthesis cannot see, so 100 ps
# of every period is held back from synthesis as setup uncertainty.
set_clock_uncertainty -setup 100 [get_clocks clk]

# Port budgets
# The SoC registers the register port, the memory port and irq_o within a
# short wire of the block, so 35% of the period is left to it on either side.
# The minimum input delay is the fastest far-side flop's clock to output, and
# outputs get no hold margin beyond the receiving flop's own.
set io_max_share 0.35
set input_max [expr {$clock_period * $io_max_share}]
set input_min 20
set output_max [expr {$clock_period * $io_max_share}]
set output_min 0

set data_inputs [get_ports {reg_req_i[*] mem_rsp_i[*]}]
set data_outputs [get_ports {reg_rsp_o[*] mem_req_o[*] irq_o}]

# Input delays
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs

# Output delays
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs

# Reset
# rst_n is not timed as data. Its net is unbuffered until placement builds
# the reset tree, so a delay on it now would only time one ideal wire, and
# the integrator releases it synchronously to clk.
set_false_path -from [get_ports rst_n]
