# Units are picoseconds, as in the ASAP7 libraries.
set clock_period 3000
set io_max 600
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

set_load 2 [all_outputs]
