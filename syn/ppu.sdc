# Units are picoseconds, as in the ASAP7 libraries.
set clock_period 3000
set io_max 600
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# PORT CLOCK
# Every port of a unit, and of the block, meets a register of a neighbour
# clocked from the same balanced tree, so the ports are timed against a
# virtual clock that stands for that register's clock. It has no latency up
# to the clock tree, as the ideal clock, and the layout then gives it this
# unit's own insertion delay as a source latency, because a virtual clock's
# network latency is dropped once the clocks are propagated.
create_clock -name port_clk -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk port_clk}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock port_clk -max $io_max $data_inputs
set_input_delay -clock port_clk -min $io_min $data_inputs
set_output_delay -clock port_clk -max $io_max [all_outputs]
set_output_delay -clock port_clk -min $io_min [all_outputs]

set_load 2 [all_outputs]
