# Szolnok-BF timing of a globally routed unit at one corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt.odb 5_1_grt.sdc

# Route again from the saved design, since the guides alone give no parasitics
pin_access
global_route {*}$::env(GLOBAL_ROUTE_ARGS)
estimate_parasitics -global_routing
set_propagated_clock [all_clocks]

# Report slack, clock latency and power
puts "corner $::env(CORNERS), global-route parasitics"
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_worst_slack -min -digits 1
report_tns -min -digits 1
report_clock_latency -digits 1
source [file join [file dirname [info script]] reset_checks.tcl]
reset_checks
report_checks -path_delay max -format end -group_path_count 3 -digits 1
report_checks -path_delay min -format end -group_path_count 3 -digits 1
report_checks -path_delay min -to [all_outputs] -format end -group_path_count 3 -digits 1
# Report the input registers where a unit has them, since a pattern that
# matches no pin stops the report
set input_registers [get_pins -quiet -hier *in_q*/D]
if {[llength $input_registers] > 0} {
  report_checks -path_delay min -through $input_registers -format end \
    -group_path_count 3 -digits 1
}
report_power

# Count the cells, leaving out the fill, tap and end cells of the layout
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[lsearch -exact {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} \
      [[$inst getMaster] getType]] < 0} {
    incr cells
  }
}
puts "cells $cells"
report_design_area
