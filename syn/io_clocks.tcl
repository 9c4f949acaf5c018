# IO CLOCK LATENCY
# Sets the source latency of the virtual IO clocks of syn/constraints.sdc to
# the median clock arrival over every register and macro clock pin, the
# earliest over the corners as -min and the latest as -max. STA takes -max for
# a late edge (launch in setup, capture in hold) and -min for an early one
# (launch in hold, capture in setup), so every input and output check sees
# the pessimistic value. Prints one line starting with the given tag.
proc cml_set_io_latency { tag } {
  foreach name {io_in_clock io_out_clock core_clock} {
    if { [llength [get_clocks -quiet $name]] != 1 } {
      error "$tag: clock $name not defined"
    }
  }

  set early {}
  set late {}
  set sinks [all_registers -clock_pins]
  foreach pin $sinks {
    set min [get_property $pin arrival_min_rise]
    set max [get_property $pin arrival_max_rise]
    if { [string is double -strict $min] && [string is double -strict $max] } {
      lappend early $min
      lappend late $max
    }
  }
  if { [llength $late] == 0 } {
    error "$tag: no clock pin with a clock arrival"
  }
  set early [lindex [lsort -real $early] [expr { [llength $early] / 2 }]]
  set late [lindex [lsort -real $late] [expr { [llength $late] / 2 }]]

  foreach name {io_in_clock io_out_clock} {
    set_clock_latency -source -min $early [get_clocks $name]
    set_clock_latency -source -max $late [get_clocks $name]
  }
  puts [format "%s sinks %d early %.1f late %.1f" $tag [llength $sinks] $early $late]
}
