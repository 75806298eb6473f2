# Timing from the clock tree on

# Take back the false path on rst_n
# Placement has buffered the reset net by this step, so its recovery and
# removal checks now count toward setup and hold like any data path.
puts "layout: timing rst_n from the clock tree step on"
unset_path_exceptions -from [get_ports rst_n]

# Pad hold at the register-file tiles
# Hold repair takes the tiles' clock pins with ION_TILE_HOLD_UNCERTAINTY in
# place of the SDC's hold uncertainty, and the global route hook gives that
# back before detailed routing, so sign-off keeps the SDC's figure.
set tile_clock_pins [get_pins -quiet -of_objects [get_cells -quiet -hierarchical -filter is_memory] \
  -filter "direction == input && is_clock"]
if {[llength $tile_clock_pins] > 0} {
  puts "layout: hold uncertainty $::env(ION_TILE_HOLD_UNCERTAINTY) ps at\
    [llength $tile_clock_pins] tile clock pins until global routing"
  set_clock_uncertainty -hold $::env(ION_TILE_HOLD_UNCERTAINTY) $tile_clock_pins
}
