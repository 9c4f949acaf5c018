source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# IO CLOCKS ON THE ROUTED TREE
# The IO clocks carry the unit's own clock insertion delay. It is measured again here,
# because the routed tree with extracted parasitics is faster than the estimate after CTS.
source [file join [file dirname [info script]] .. syn io_clocks.tcl]
cml_set_io_latency io_latency_signoff

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $corner] $min_max]
    puts "signoff $corner $check [sta::format_time $slack 1]"
  }
}
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay min_max -digits 1 -fields {fanout}
}

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { [$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW} } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
puts "signoff cells $cells"
puts "signoff cell_area [format %.1f $cell_area]"
puts "signoff macros $macros"
puts "signoff macro_area [format %.1f $macro_area]"

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "signoff unrouted $unrouted"
