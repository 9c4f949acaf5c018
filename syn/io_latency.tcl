foreach name {io_in_clock io_out_clock core_clock} {
  if { [llength [get_clocks -quiet $name]] != 1 } {
    error "io_latency: clock $name not defined"
  }
}

# INSERTION DELAY
# Median clock arrival over every register and macro clock pin, the earliest
# over the corners and the latest.
estimate_parasitics -placement
set early {}
set late {}
foreach pin [all_registers -clock_pins] {
  set min [get_property $pin arrival_min_rise]
  set max [get_property $pin arrival_max_rise]
  if { [string is double -strict $min] && [string is double -strict $max] } {
    lappend early $min
    lappend late $max
  }
}
if { [llength $late] == 0 } {
  error "io_latency: no clock pin with a clock arrival"
}

proc io_median { values } {
  set sorted [lsort -real $values]
  return [lindex $sorted [expr { [llength $sorted] / 2 }]]
}
set early [io_median $early]
set late [io_median $late]

# IO CLOCK LATENCY
# Both clocks get the same pair. STA takes -max for a late edge (launch in
# setup, capture in hold) and -min for an early one (launch in hold, capture
# in setup), so every input and output check sees the pessimistic value.
foreach name {io_in_clock io_out_clock} {
  set_clock_latency -source -min $early [get_clocks $name]
  set_clock_latency -source -max $late [get_clocks $name]
}
puts [format "io_latency sinks %d early %.1f late %.1f" \
  [llength [all_registers -clock_pins]] $early $late]

# CLOCK TREE REPAIR
# Run here because SKIP_CTS_REPAIR_TIMING keeps cts.tcl from repairing before
# the IO clock latencies are set.
repair_timing_helper
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  error "io_latency: detailed placement after repair failed: $msg"
}
check_placement -verbose
