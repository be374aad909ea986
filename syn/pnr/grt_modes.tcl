# Global routing repairs setup and hold with the port clock of each corner.
source [file join [file dirname [info script]] port_latency.tcl]

port_latency_modes $::env(RESULTS_DIR)/4_cts.sdc
estimate_parasitics -placement
foreach line [port_latency_align] {
  puts $line
}

# The repair of this stage times the tree on the global routes, which do not
# put it where the placement estimate did, so the port clocks are aligned
# again just before it, on the same wires. The flow has no hook there, so its
# repair step is wrapped.
rename ::repair_timing_helper ::repair_timing_helper_unaligned

proc ::repair_timing_helper {args} {
  foreach line [port_latency_align] {
    puts $line
  }
  repair_timing_helper_unaligned {*}$args
}
