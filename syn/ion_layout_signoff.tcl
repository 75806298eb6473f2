# Sign-off figures of each corner

set signoff_file $::env(REPORTS_DIR)/6_ion_signoff.rpt
set signoff [open $signoff_file w]

# Write the worst setup and hold slack of each corner, in ps
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $signoff "slack $corner $side none"
    } else {
      set slack [get_property [lindex $ends 0] slack]
      puts $signoff "slack $corner $side [format %.1f $slack]"
    }
  }
}

# Count signal nets with two or more pins and those left without wires
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "nets $nets unrouted $unrouted"

puts $signoff "end"
close $signoff
puts "layout: corner slacks and routed nets in $signoff_file"
