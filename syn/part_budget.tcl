# Szolnok-BF timing at the pins of the parts inside one unit

foreach lib $::env(SZB_BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SZB_BUDGET_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SZB_BUDGET_SDC)

# Time the reset pins as well, so that a reset pin of a part gets a budget
# like any other pin
set sta_recovery_removal_checks_enabled 1
set sta_preset_clear_arcs_enabled 0

# Update the timing before any pin is queried. A property query that starts
# the update while the pins of a net are being walked crashes OpenSTA.
set worst [sta::worst_slack_cmd max]
puts "\[budget\] $::env(DESIGN_NAME) timed, worst slack [sta::format_time $worst 1] ps"

# Tell a finite time in ps from the infinite time of an untimed pin
proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e9}]
}

# Latest arrival at a pin for one transition, or nothing when it has none
proc arrival_at {pin edge} {
  set value [get_property $pin arrival_max_$edge]
  if {[finite $value]} {
    return $value
  }
  return {}
}

# Required time at a pin for one transition, or nothing when no check is
# reached
proc required_at {pin edge} {
  set arrival [get_property $pin arrival_max_$edge]
  set slack [get_property $pin slack_max_$edge]
  if {[finite $arrival] && [finite $slack]} {
    return [expr {$arrival + $slack}]
  }
  return {}
}

# Format a time in ps, or a dash for none
proc time_text {value} {
  if {$value eq {}} {
    return -
  }
  return [format %.1f $value]
}

# Gather the pins of every hierarchical instance
set pins {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    lappend pins {*}[get_pins -of_objects $cell]
  }
}
puts "\[budget\] [llength $pins] pins of hierarchical instances"

# Write the latest arrival of each transition on the side that drives each
# pin and the earliest required time on the side that it drives, mark a side
# that is a port of the unit, and give the value of a pin that is constant in
# the unit. A port pin has no instance in its name. The transitions are kept
# apart, because a path that inverts on its way from one pin to the next
# would otherwise take the later arrival of the two at the first pin.
set out [open $::env(SZB_BUDGET_OUT).part w]
puts $out "# pin direction arrival_rise arrival_fall required_rise required_fall\
  driven_by_port drives_port_only value"
foreach pin $pins {
  set name [get_full_name $pin]
  set direction [get_property $pin direction]
  set net [$pin net]
  if {$net eq "NULL" || $net eq ""} {
    puts $out "$name $direction - - - - 0 0 X"
    continue
  }
  set inside "[file dirname $name]/"
  set width [string length $inside]
  array set arrival {rise {} fall {}}
  array set required {rise {} fall {}}
  set from_port 0
  set to_ports 0
  set to_cells 0
  foreach driver [sta::net_driver_pins $net] {
    set driver_name [get_full_name $driver]
    set within [expr {[string range $driver_name 0 [expr {$width - 1}]] eq $inside}]
    if {$within != ($direction eq "output")} {
      continue
    }
    if {[string first / $driver_name] < 0} {
      set from_port 1
    }
    foreach edge {rise fall} {
      set value [arrival_at $driver $edge]
      if {$value ne {} && ($arrival($edge) eq {} || $value > $arrival($edge))} {
        set arrival($edge) $value
      }
    }
  }
  foreach load [sta::net_load_pins $net] {
    set load_name [get_full_name $load]
    set within [expr {[string range $load_name 0 [expr {$width - 1}]] eq $inside}]
    if {$within != ($direction eq "input")} {
      continue
    }
    if {[string first / $load_name] < 0} {
      incr to_ports
    } else {
      incr to_cells
    }
    foreach edge {rise fall} {
      set value [required_at $load $edge]
      if {$value ne {} && ($required($edge) eq {} || $value < $required($edge))} {
        set required($edge) $value
      }
    }
  }
  set port_only [expr {$to_ports > 0 && $to_cells == 0}]
  set value X
  foreach leaf [concat [sta::net_driver_pins $net] [sta::net_load_pins $net]] {
    set value [sta::pin_sim_logic_value $leaf]
    break
  }
  puts $out [join [list $name $direction [time_text $arrival(rise)] [time_text $arrival(fall)] \
    [time_text $required(rise)] [time_text $required(fall)] $from_port $port_only $value]]
}
close $out
file rename -force $::env(SZB_BUDGET_OUT).part $::env(SZB_BUDGET_OUT)
puts "\[budget\] done"
