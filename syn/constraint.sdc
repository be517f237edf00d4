# Szolnok-BF timing constraints, picoseconds

set clock_period 2350
set io_max 700
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

set data_inputs [remove_from_collection [all_inputs] [get_ports {clk_i rst_ni probe_id_i*}]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The reset is asserted asynchronously and released through the reset
# synchronizer, and the probe identifier goes through a two-flop synchronizer,
# so neither input path is timed.
set_false_path -from [get_ports rst_ni]
set_false_path -from [get_ports probe_id_i*]
