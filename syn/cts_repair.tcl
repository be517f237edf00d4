# Szolnok-BF setup and hold repair after the clock tree

# Repair setup and hold as the clock tree step of the flow does, with a
# higher limit on the buffers inserted, then legalize the new cells. A part
# whose hold repair stops at the limit of one pass takes further passes
# (SZB_HOLD_REPAIR_PASSES), each with the same limit.
set passes 1
if { [info exists ::env(SZB_HOLD_REPAIR_PASSES)] } {
  set passes $::env(SZB_HOLD_REPAIR_PASSES)
}
for { set pass 1 } { $pass <= $passes } { incr pass } {
  puts "Setup and hold repair, pass $pass of $passes"
  repair_timing_helper -max_buffer_percent $::env(SZB_HOLD_BUFFER_PERCENT)
}

set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the hold repair: $message"
}
check_placement -verbose
