# Szolnok-BF timing of the synthesized netlist at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time data pins only. The reset net is unbuffered until placement, so its
# recovery and removal checks are left to the placed design.
set sta_recovery_removal_checks_enabled 0
set sta_preset_clear_arcs_enabled 0

set out $::env(SZB_STA_DIR)

# Buffer the nets that enter repeated units when asked to. A unit synthesized
# alone sees such a net as one output, so it leaves it unbuffered however many
# loads it reaches in the stitched netlist.
if { [info exists ::env(SZB_STA_BUFFER)] && $::env(SZB_STA_BUFFER) } {
  repair_design
}

# Report the worst slack and the worst paths
report_worst_slack -max -digits 1 > $out/sta_summary.txt
report_tns -digits 1 >> $out/sta_summary.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out/sta_paths.txt
