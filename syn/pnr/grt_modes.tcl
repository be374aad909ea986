# Global routing repairs setup and hold with the port clock of each corner.
source [file join [file dirname [info script]] port_latency.tcl]

port_latency_modes $::env(RESULTS_DIR)/4_cts.sdc
estimate_parasitics -placement
foreach line [port_latency_align] {
  puts $line
}
