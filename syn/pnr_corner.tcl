# Szolnok-BF timing, area and power of the routed design at one corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Use the extracted parasitics and the built clock tree
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set corner $::env(CORNERS)
set out $::env(SZB_PNR_DIR)/corner_$corner.txt

# Report slack and total negative slack
puts "corner $corner"
set file [open $out w]
puts $file "corner $corner"
close $file
report_worst_slack -max -digits 1 >> $out
report_tns -max -digits 1 >> $out
set file [open $out a]
puts $file "hold"
close $file
report_worst_slack -min -digits 1 >> $out
report_tns -min -digits 1 >> $out

# Report recovery and removal at the asynchronous reset pins apart, and
# count the pins that no check reaches
source [file join [file dirname [info script]] reset_checks.tcl]
reset_checks $out

# Report the core and the cell area
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_um2 [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set file [open $out a]
puts $file [format "core area %.1f um^2" $core_um2]
close $file
# The flow's area report goes to its log, not to a channel, so form the line here
set cell_um2 [expr {[rsz::design_area] * 1e12}]
set file [open $out a]
puts $file [format "Design area %.1f um^2 %.1f%% utilization" $cell_um2 \
  [expr {100.0 * $cell_um2 / $core_um2}]]
close $file

# Count the cells, leaving out the fill, tap and end cells of the layout
set cells 0
foreach inst [$block getInsts] {
  if {[lsearch -exact {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} \
      [[$inst getMaster] getType]] < 0} {
    incr cells
  }
}
set file [open $out a]
puts $file "cells $cells"
close $file

# Report power
report_power >> $out
report_checks -path_delay max -group_path_count 5 -digits 1 > $::env(SZB_PNR_DIR)/paths_max_$corner.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $::env(SZB_PNR_DIR)/paths_min_$corner.txt
