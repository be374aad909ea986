# The virtual clock of the ports stands for the clock at a neighbour's
# registers, so once the tree is built its source latency is set to the
# arrival of the real clocks at this unit's own registers. The arrival
# differs by corner and a mode holds one latency, so each corner is timed in
# a mode of its own, with the constraints read into each.

# MODES
# The flow reads the libraries of one corner, with no corners named. Those of
# the others are read here, and each corner gets a mode and a scene.
proc port_latency_modes {sdc_file} {
  set corners $::env(PORT_CORNERS)
  foreach corner [lrange $corners 1 end] {
    foreach lib $::env(${corner}_LIB_FILES) {
      if {$lib ni $::env(LIB_FILES)} {
        read_liberty $lib
      }
    }
  }
  foreach corner $corners {
    set_mode $corner
    read_sdc $sdc_file
  }
  foreach corner $corners {
    define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
  }
  set_mode [lindex $corners 0]

  # Wire values are set per scene, so the new scenes need them again.
  if {[env_var_exists_and_non_empty LAYER_PARASITICS_FILE]} {
    source $::env(LAYER_PARASITICS_FILE)
  } else {
    source $::env(PLATFORM_DIR)/setRC.tcl
  }

  # With several scenes the flow's own reports must name a corner, which
  # they do for each one listed in CORNERS.
  set ::env(CORNERS) $corners
}

# Earliest and latest arrival of a clock at its register pins in one scene.
proc port_latency_arrivals {clock scene} {
  sta::redirect_string_begin
  report_clock_latency -clocks $clock -scenes $scene -digits 2
  set text [sta::redirect_string_end]
  if {![regexp {rise -> rise.*?\n\s*(-?[\d.]+)\s+(-?[\d.]+)\s+latency\n} $text -> early late]} {
    error "port_latency: no clock latency of $clock in scene $scene"
  }
  return [list $early $late]
}

# ALIGNMENT
# Propagates the real clocks of each corner's mode and gives its virtual
# clocks the soonest and the last arrival of the real ones as source
# latency. Returns the figures as lines for a report.
proc port_latency_align {} {
  set lines {}
  foreach corner $::env(PORT_CORNERS) {
    set_mode $corner
    set real_clocks {}
    set virtual_clocks {}
    foreach clock [all_clocks] {
      if {[get_property $clock is_virtual]} {
        lappend virtual_clocks $clock
      } else {
        lappend real_clocks $clock
      }
    }
    if {[llength $real_clocks] == 0 || [llength $virtual_clocks] == 0} {
      error "port_latency: mode $corner needs a clock with a source and a virtual clock"
    }
    set_propagated_clock $real_clocks

    set early ""
    set late ""
    foreach clock $real_clocks {
      lassign [port_latency_arrivals [get_name $clock] $corner] clock_early clock_late
      if {$early eq "" || $clock_early < $early} {
        set early $clock_early
      }
      if {$late eq "" || $clock_late > $late} {
        set late $clock_late
      }
    }
    foreach clock $virtual_clocks {
      set_clock_latency -source -early $early $clock
      set_clock_latency -source -late $late $clock
      lappend lines [format "latency %s %s early %.2f late %.2f" \
        $corner [get_name $clock] $early $late]
    }
  }
  set_mode [lindex $::env(PORT_CORNERS) 0]
  return $lines
}
