# Szolnok-BF timing constraints, picoseconds

set clock_period 2350

# Block ports carry the delays of the system around the block
set io_max 700
set io_min 50

# A port between two units gets half the period on each side, so a path
# that leaves one unit and enters the next fits in the cycle whenever both
# units meet their own constraints. For hold, the receiving unit assumes
# that its input holds for 50 ps after the clock edge, and the driving unit
# must hold its output that long (a negative minimum output delay).
set unit_max [expr {$clock_period / 2}]
set unit_input_min 50
set unit_output_min -50

# The transmit codes and HV level of szb_txbf and the registered safety
# limits leave a register, or a few gates after one, while szb_safe checks
# them in the cycle in which it drives the pulser. Those ports get 700 ps on
# the receiving side and the rest of the period on the driving side.
set early_max 700
set late_max [expr {$clock_period - $early_max}]

create_clock -name clk -period $clock_period [get_ports clk_i]

# Unit ports that are block ports as well
set block_facing {
  szb_rxin {lane_req_i* lane_rsp_o*}
  szb_cfg {apb_req_i* apb_rsp_o* irq_o}
  szb_dma {axi_req_o* axi_rsp_i*}
  szb_safe {pulser_o* hv_sel_o*}
  szb_casc {casc_in_req_i* casc_in_rsp_o* casc_out_req_o* casc_out_rsp_i*}
  szb_seq {sync_i}
}

# Ports that take the uneven split above
set early_inputs {
  szb_safe {code_i* hv_i* limits_i*}
  szb_seq {safe_limits_i*}
  szb_cfg {safe_limits_i*}
}
set late_outputs {
  szb_txbf {code_o* hv_o*}
  szb_top_logic {cut_u_safe_limits_i* cut_u_seq_safe_limits_i* cut_u_cfg_safe_limits_i*}
}

# Sort the ports of the design being timed. The top level, or its own logic
# cut from the units (whose former unit pins are named cut_*), faces the
# system, and any other design is a unit or a part of one.
set design $::env(DESIGN_NAME)
set untimed {}
if {[string match szb_top* $design]} {
  set untimed [get_ports -quiet {rst_ni probe_id_i*}]
  set block [get_ports -quiet *]
} elseif {[dict exists $block_facing $design]} {
  set block [get_ports -quiet [dict get $block_facing $design]]
} else {
  set block {}
}
array set untimed_name {}
foreach port $untimed {
  set untimed_name([get_full_name $port]) 1
}
array set block_name {}
foreach port $block {
  set name [get_full_name $port]
  if {![string match cut_* $name]} {
    set block_name($name) 1
  }
}
array set early_name {}
if {[dict exists $early_inputs $design]} {
  foreach port [get_ports -quiet [dict get $early_inputs $design]] {
    set early_name([get_full_name $port]) 1
  }
}
array set late_name {}
if {[dict exists $late_outputs $design]} {
  foreach port [get_ports -quiet [dict get $late_outputs $design]] {
    set late_name([get_full_name $port]) 1
  }
}
set block_inputs {}
set early_ports {}
set unit_inputs {}
set block_outputs {}
set late_ports {}
set unit_outputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[info exists untimed_name($name)]} {
    continue
  } elseif {[info exists block_name($name)]} {
    lappend block_inputs $port
  } elseif {[info exists early_name($name)]} {
    lappend early_ports $port
  } else {
    lappend unit_inputs $port
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[info exists block_name($name)]} {
    lappend block_outputs $port
  } elseif {[info exists late_name($name)]} {
    lappend late_ports $port
  } else {
    lappend unit_outputs $port
  }
}

if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk -max $io_max $block_inputs
  set_input_delay -clock clk -min $io_min $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk -max $io_max $block_outputs
  set_output_delay -clock clk -min $io_min $block_outputs
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock clk -max $unit_max $unit_inputs
  set_input_delay -clock clk -min $unit_input_min $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -clock clk -max $unit_max $unit_outputs
  set_output_delay -clock clk -min $unit_output_min $unit_outputs
}
if {[llength $early_ports] > 0} {
  set_input_delay -clock clk -max $early_max $early_ports
  set_input_delay -clock clk -min $unit_input_min $early_ports
}
if {[llength $late_ports] > 0} {
  set_output_delay -clock clk -max $late_max $late_ports
  set_output_delay -clock clk -min $unit_output_min $late_ports
}

# A part laid out inside its unit has pins that are no ports of the unit.
# Their maximum delays come from a file made from the timing of the whole
# unit, which splits the slack of the path at each pin evenly between the
# two sides, because half the period on each side fails paths that run
# through a few gates on both sides of the cut.
if {[info exists ::env(SZB_PART_BUDGET)] && $::env(SZB_PART_BUDGET) ne ""} {
  source $::env(SZB_PART_BUDGET)
}

# The block's reset pin is asserted asynchronously and released through the
# reset synchronizer, and the probe identifier goes through a two-flop
# synchronizer, so neither path from the top's own pins is timed. Every other
# reset is a synchronizer output released on a clock edge, so the reset input
# of a unit or part takes the unit budget above and its recovery and removal
# are checked.
if {[llength $untimed] > 0} {
  set_false_path -from $untimed
}
