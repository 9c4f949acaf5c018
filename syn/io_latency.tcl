source [file join [file dirname [info script]] io_clocks.tcl]

# INSERTION DELAY AFTER CTS
estimate_parasitics -placement
cml_set_io_latency io_latency

# CLOCK TREE REPAIR
# Run here because SKIP_CTS_REPAIR_TIMING keeps cts.tcl from repairing before
# the IO clock latencies are set.
repair_timing_helper
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  error "io_latency: detailed placement after repair failed: $msg"
}
check_placement -verbose
