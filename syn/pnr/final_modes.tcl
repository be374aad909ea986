# The modes of the corners are made before the final extraction, so that its
# parasitics reach every scene. signoff.tcl sets the port clocks.
source [file join [file dirname [info script]] port_latency.tcl]

port_latency_modes $::env(RESULTS_DIR)/6_1_fill.sdc
