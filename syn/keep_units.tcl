# Szolnok-BF units kept as modules in the synthesized reduced top

# Mark every instance of a unit named in SZB_KEEP_UNITS, so that the size
# threshold of the flow does not flatten a unit whose own logic is small
# beside its sub-modules, and each unit can be cut from the netlist. The
# frontend names a module by its unit and instance path, joined by "$".
set listing [tee -q -s result.string ls]
set kept 0
foreach line [split $listing "\n"] {
  set module [string trimleft [string trim $line] "\\"]
  set base [lindex [split $module "$"] 0]
  if { [lsearch -exact $::env(SZB_KEEP_UNITS) $base] >= 0 } {
    # Match the brackets of the instance path as any character
    set pattern [string map {[ ? ] ?} $module]
    yosys setattr -mod -set keep_hierarchy 1 $pattern
    incr kept
  }
}
puts "\[keep_units\] $kept modules kept"
