# Reset timing from the clock tree on

# Take back the false path on rst_n
# Placement has buffered the reset net by this step, so its recovery and
# removal checks now count toward setup and hold like any data path.
puts "layout: timing rst_n from the clock tree step on"
unset_path_exceptions -from [get_ports rst_n]
