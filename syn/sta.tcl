# Szolnok-BF timing of the synthesized netlist at the slow corner

# Read the netlist alone when one is given, with the slow corner libraries and
# without the layout views or a design database, because the stitched full
# top does not fit in memory through the flow's database. Otherwise load the
# flow's synthesized design.
if { [info exists ::env(SZB_STA_NETLIST)] } {
  foreach lib $::env(SZB_STA_LIBS) {
    read_liberty $lib
  }
  read_verilog $::env(SZB_STA_NETLIST)
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(SZB_STA_SDC)
} else {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 1_synth.odb 1_synth.sdc
}

# Time data pins only. The reset nets are unbuffered until placement, so
# their recovery and removal are checked on the placed units of make pnr.
set sta_recovery_removal_checks_enabled 0
set sta_preset_clear_arcs_enabled 0

set out $::env(SZB_STA_DIR)

# Buffer the nets that enter repeated units when asked to. A unit synthesized
# alone sees such a net as one output, so it leaves it unbuffered however many
# loads it reaches in the stitched netlist.
if { [info exists ::env(SZB_STA_BUFFER)] && $::env(SZB_STA_BUFFER) } {
  repair_design
}

# Report the worst paths
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out/sta_paths.txt

# Write the summary last and rename it into place, so that a run stopped
# early leaves no summary, and close the log with a line the caller checks
set worst [sta::format_time [sta::worst_slack_cmd max] 1]
set tns [sta::format_time [sta::total_negative_slack_cmd max] 1]
set summary [open $out/sta_summary.part w]
puts $summary "worst slack max $worst"
puts $summary "tns max $tns"
close $summary
file rename -force $out/sta_summary.part $out/sta_summary.txt
puts "\[sta\] worst slack $worst ps, total negative slack $tns ps"
puts "\[sta\] done"
