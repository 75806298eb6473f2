# Tile hold margin back to the SDC's

# Drop the tiles' own hold uncertainty
# The last hold repair has run, so the routed layout is timed with the
# clock's uncertainty alone.
set tile_clock_pins [get_pins -quiet -of_objects [get_cells -quiet -hierarchical -filter is_memory] \
  -filter "direction == input && is_clock"]
if {[llength $tile_clock_pins] > 0} {
  puts "layout: SDC hold uncertainty back at [llength $tile_clock_pins] tile clock pins"
  unset_clock_uncertainty -hold $tile_clock_pins
}
