# Ionia-EMB layout constraints

# Times are in ps and loads in fF, the units of the ASAP7 libraries. The same
# file serves the whole block and each unit laid out alone, so ports are
# taken by direction, not by name.

# Engine and AXI clock, 575 MHz
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Clock margin
# The flow times the clock tree it builds at the WC and BC corners, but it
# models no clock jitter and no on-chip variation within a corner, so 50 ps of
# setup and 10 ps of hold are held back for them.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets
# The SoC side is taken to register both AXI ports and irq_o within a short
# wire of the block, so 35% of the period is left to it on either side. The
# minimum input delay is the fastest far-side flop's clock to output, and
# outputs ask no hold margin beyond the receiving flop's own.
set io_max_share 0.35
set input_max [expr {$clock_period * $io_max_share}]
set input_min 20
set output_max [expr {$clock_period * $io_max_share}]
set output_min 0

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Input delays, rst_n included
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs

# Output delays
set_output_delay -max $output_max -clock clk $outputs
set_output_delay -min $output_min -clock clk $outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 $outputs

# Reset until placement
# rst_n is false until the placement step has buffered its net, because a
# delay on one unbuffered net of some 100,000 loads only misleads synthesis
# and global placement. The hook of the clock tree step takes this exception
# back, so recovery and removal are timed from there to sign-off.
set_false_path -from [get_ports rst_n]
