# Szolnok-BF recovery and removal at the asynchronous pins of the registers

# Write the worst recovery and removal slack over the asynchronous register
# pins that are not tied off, and the number of those that no check reaches,
# to a file or to the log. The synchronizer flops take the block's own reset
# pin, which is not timed, so they are left out of that count.
proc reset_checks {{out {}}} {
  set pins 0
  set untimed 0
  set recovery {}
  set removal {}
  foreach pin [all_registers -async_pins] {
    # Skip a set or reset pin tied off
    if {[sta::pin_sim_logic_value $pin] in {0 1}} {
      continue
    }
    incr pins
    set max [get_property $pin slack_max]
    set min [get_property $pin slack_min]
    set timed 0
    if {[string is double -strict $max] && abs($max) < 1e9} {
      set timed 1
      if {$recovery eq {} || $max < $recovery} {
        set recovery $max
      }
    }
    if {[string is double -strict $min] && abs($min) < 1e9} {
      set timed 1
      if {$removal eq {} || $min < $removal} {
        set removal $min
      }
    }
    if {!$timed && ![string match *u_rst_sync* [get_full_name $pin]]} {
      incr untimed
    }
  }
  set lines [list "reset pins $pins untimed $untimed"]
  foreach {name value} [list recovery $recovery removal $removal] {
    if {$value eq {}} {
      lappend lines "$name slack none"
    } else {
      lappend lines [format "%s slack %.1f" $name $value]
    }
  }
  if {$out eq {}} {
    foreach line $lines {
      puts $line
    }
  } else {
    set file [open $out a]
    foreach line $lines {
      puts $file $line
    }
    close $file
  }
}
