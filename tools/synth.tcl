# Synthesis for ASAP7
#
# Usage: gatesyn tools/synth.tcl FILE_LIST TOP SDC OUT_DIR [STAGES_DIR]
#   The netlist, the reports and summary.txt go to OUT_DIR. With STAGES_DIR,
#   the inner stages that guide the equivalence check are written there.
#   SYNTH_KEEP_MODULES in the environment names modules whose boundaries
#   stay in the netlist, with the ports of their source. SYNTH_PARAMETERS
#   gives parameters of the top as NAME=VALUE words, such as
#   Cfg=ion_pkg::IonCfgQ for a unit of build Q synthesized alone.

if {[llength $argv] < 4 || [llength $argv] > 5} {
  puts stderr "synth: usage: gatesyn tools/synth.tcl FILE_LIST TOP SDC OUT_DIR \[STAGES_DIR\]"
  exit 2
}
lassign $argv file_list top sdc out_dir stages_dir

# Slow corner, regular Vt
set platform_dir $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM
set vt RVT
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_${vt}_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_${vt}_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_${vt}_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_${vt}_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_${vt}_SS_nldm_211120.lib.gz]
set macro_cells [list fakeregfile_128x64 fakeregfile_32x46 fakeram7_256x32]
set macro_libs {}
foreach cell $macro_cells {
  lappend macro_libs $lib_dir/$cell.lib
}

# Read the standard cells first, since the first library sets the time unit
puts "synth: libraries $vt SS, macros [llength $macro_libs]"
foreach lib [concat $cell_libs $macro_libs] {
  if {![file readable $lib]} {
    puts stderr "synth: missing library $lib"
    exit 2
  }
  read_liberty $lib
}

# Take the platform's dont-use patterns from its config.mk
set dont_use {}
set config [open $platform_dir/config.mk]
while {[gets $config line] >= 0} {
  if {[regexp {^\s*export\s+DONT_USE_CELLS\s*[+:?]?=\s*(.*)$} $line -> words]} {
    lappend dont_use {*}$words
  }
}
close $config
if {[llength $dont_use] == 0} {
  puts stderr "synth: no DONT_USE_CELLS in $platform_dir/config.mk"
  exit 2
}
puts "synth: dont-use $dont_use"
set_dont_use $dont_use

# Settings
# A netlist for the equivalence proof also keeps every macro that nothing
# reads, because the proof's reference keeps them all and pairs macros one to
# one.
set_design_rules -same_polarity
if {$stages_dir ne {}} {
  set_design_rules -keep_macros
}
set_reset_inputs rst_n
if {[info exists env(NUM_CORES)] && [string is integer -strict $env(NUM_CORES)]} {
  set_thread_count $env(NUM_CORES)
}

# Read the sources of the file list
set sources {}
set list_file [open $file_list]
while {[gets $list_file line] >= 0} {
  regsub {//.*$} $line {} line
  regsub {#.*$} $line {} line
  foreach word $line {
    lappend sources $word
  }
}
close $list_file
puts "synth: $top from [llength $sources] files of $file_list"

# Keep the named modules apart, each built in place with the times of the
# whole design, so that each can be proved against its own source
if {[info exists env(SYNTH_KEEP_MODULES)] && [llength $env(SYNTH_KEEP_MODULES)] > 0} {
  puts "synth: keeping $env(SYNTH_KEEP_MODULES)"
  set_keep_hierarchy -in_place {*}$env(SYNTH_KEEP_MODULES)
}
set blackboxes {}
foreach cell $macro_cells {
  lappend blackboxes -blackbox $cell
}

# Set the top's parameters where given
set parameters {}
if {[info exists env(SYNTH_PARAMETERS)]} {
  foreach word $env(SYNTH_PARAMETERS) {
    if {![regexp {^\w+=\S+$} $word]} {
      puts stderr "synth: parameter '$word' is not NAME=VALUE"
      exit 2
    }
    lappend parameters -parameter $word
  }
}
if {[llength $parameters] > 0} {
  puts "synth: parameters of $top: $env(SYNTH_PARAMETERS)"
}
read_rtl -top $top -define ION_ASAP7_MACROS {*}$blackboxes {*}$parameters {*}$sources
read_sdc $sdc

# Synthesize, keeping the stages where asked
if {$stages_dir ne {}} {
  file delete -force $stages_dir
  synthesize -stages $stages_dir
} else {
  synthesize
}
file mkdir $out_dir
write_netlist $out_dir/$top.v

# Tool reports
report_results > $out_dir/results.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_checks -path_count 5000 -format end > $out_dir/endpoints.txt
report_cell_usage -flat > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt

# Write the summary that the report script reads
proc strip_indexes {name} {
  regsub {\$.*$} $name {} name
  regsub -all {\[[^]]*\]} $name {} name
  return $name
}

set summary [open $out_dir/summary.txt w]
puts $summary "design\t$top"
puts $summary "period_ps\t[get_property [get_clocks clk] period]"
puts $summary "worst_slack_ps\t[format %.1f [worst_slack -max]]"
puts $summary "total_negative_slack_ps\t[format %.1f [total_negative_slack -max]]"

# Worst slack of the layout estimate
set estimate_slack {}
set estimate [open $out_dir/estimate.txt]
set module $top
while {[gets $estimate line] >= 0} {
  regexp {^Module (\S+):} $line -> module
  if {[regexp {^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)} $line -> from to slack]} {
    if {$estimate_slack eq {} || $slack < $estimate_slack} {
      set estimate_slack $slack
      set estimate_path "$module:$from\t$module:$to"
    }
  }
}
close $estimate
if {$estimate_slack ne {}} {
  puts $summary "estimate_slack_ps\t[format %.1f $estimate_slack]\t$estimate_path"
}

# Cells, flops and macros
set macros [get_cells -filter "is_macro==true"]
set macro_names {}
foreach cell $macros {
  lappend macro_names [get_full_name $cell]
}
set flop_count 0
array set flop_groups {}
array set flop_areas {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {[lsearch -exact $macro_names $name] >= 0} {
    continue
  }
  incr flop_count
  set group [strip_indexes $name]
  if {![info exists flop_groups($group)]} {
    set flop_groups($group) 0
    set flop_areas($group) 0.0
  }
  incr flop_groups($group)
  set flop_areas($group) [expr {$flop_areas($group) + [get_property $cell area]}]
}
set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
puts $summary "cells\t[llength $cells]"
puts $summary "area_um2\t[format %.1f $area]"
puts $summary "flops\t$flop_count"
puts $summary "macros\t[llength $macros]"

# Macros by the RAM wrapper that holds them
array set macro_groups {}
array set macro_areas {}
foreach cell $macros {
  set name [get_full_name $cell]
  set wrapper $name
  regsub {\.gen_macros\..*$} $name {} wrapper
  set ref [get_property $cell ref_name]
  set key "$wrapper\t$ref"
  if {![info exists macro_groups($key)]} {
    set macro_groups($key) 0
  }
  incr macro_groups($key)
  set macro_areas($ref) [get_property $cell area]
}
foreach key [lsort [array names macro_groups]] {
  puts $summary "macro_group\t$key\t$macro_groups($key)"
}
foreach ref [lsort [array names macro_areas]] {
  puts $summary "macro_area_um2\t$ref\t[format %.3f $macro_areas($ref)]"
}
foreach group [lsort [array names flop_groups]] {
  puts $summary "flop_group\t$group\t$flop_groups($group)"
  puts $summary "flop_group_area_um2\t$group\t[format %.3f $flop_areas($group)]"
}

# Setup endpoints, worst first
set endpoints [open $out_dir/endpoints.txt]
while {[gets $endpoints line] >= 0} {
  if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> to slack from]} {
    puts $summary "path\t$slack\t$from\t$to"
  }
}
close $endpoints
puts $summary "end"
close $summary
puts "synth: summary in $out_dir/summary.txt"
