# Szolnok-BF black boxes for the top level logic of the stitched synthesis

# Empty every unit right below the top that was synthesized on its own and
# give it the unit's plain name, so that the top level logic instances the
# unit netlists by name. The units take type parameters, which the frontend
# cannot leave as black boxes.
set listing [tee -q -s result.string ls]
foreach line [split $listing "\n"] {
  set module [string trim $line]
  set parts [split [string trimleft $module "\\"] "$"]
  set base [lindex $parts 0]
  set depth [llength [split [lindex $parts 1] "."]]
  if { [lsearch -exact $::env(SZB_GLUE_BOXES) $base] >= 0 && $depth == 2 } {
    yosys blackbox $module
    yosys rename $module $base
    yosys chtype -map $module $base
  }
}
