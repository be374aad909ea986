# The reset net has no buffers before placement, so its slew would make
# every reset path fail in the floorplan repair. It is left untimed there and
# timed again once the floorplan is written.
set_false_path -comment "reset unbuffered before placement" -from [get_ports rst_n]
