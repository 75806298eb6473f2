# Tile hold margin for the repair after global routing

# Pad hold at the register-file tiles
# The repair of this step takes the tiles' clock pins with
# ION_TILE_HOLD_UNCERTAINTY in place of the SDC's hold uncertainty, and the
# step's closing hook gives that back before detailed routing.
set tile_clock_pins [get_pins -quiet -of_objects [get_cells -quiet -hierarchical -filter is_memory] \
  -filter "direction == input && is_clock"]
if {[llength $tile_clock_pins] > 0} {
  puts "layout: hold uncertainty $::env(ION_TILE_HOLD_UNCERTAINTY) ps at\
    [llength $tile_clock_pins] tile clock pins for the global route repair"
  set_clock_uncertainty -hold $::env(ION_TILE_HOLD_UNCERTAINTY) $tile_clock_pins
}
