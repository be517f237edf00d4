# Szolnok-BF pins of the compounding unit

# Put the clock in the middle of the top edge above the channel, so that
# the tree starts next to its registers and the macro clock pins, the
# inputs along the same edge and the outputs along the bottom edge
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr {double([$die xMin] + [$die xMax]) / 2 / $dbu}]
set spread 60

set_io_pin_constraint -pin_names {clk_i} \
  -region top:[expr {$middle - 1}]-[expr {$middle + 1}]
set_io_pin_constraint -pin_names [get_ports -quiet {beam_i* group_cut_i rst_ni}] \
  -region top:[expr {$middle - $spread}]-[expr {$middle + $spread}]
set_io_pin_constraint -pin_names [get_ports -quiet {beam_o* drop_o* sat_o*}] \
  -region bottom:[expr {$middle - $spread}]-[expr {$middle + $spread}]
