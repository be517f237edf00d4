# Szolnok-BF timing constraints, picoseconds

set clock_period 2350
set io_max 700
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# Leave out the ports that the next rule exempts. A unit synthesized alone
# may have no probe identifier port, so the lookup is quiet.
set untimed_inputs [get_ports -quiet {rst_ni probe_id_i*}]
set data_inputs [all_inputs -no_clocks]
foreach port $untimed_inputs {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The reset is asserted asynchronously and released through the reset
# synchronizer, and the probe identifier goes through a two-flop synchronizer,
# so neither input path is timed.
if {[llength $untimed_inputs] > 0} {
  set_false_path -from $untimed_inputs
}
