# The reset net has no buffers before placement, so its slew would make
# every reset path fail in the floorplan repair. It is left untimed there and
# timed again once the floorplan is written.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -comment "reset unbuffered before placement" -from $reset_ports
}
