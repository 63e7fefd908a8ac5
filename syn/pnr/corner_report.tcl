# Setup, hold, recovery and removal at both corners after routing. The flow's
# own figures are the worst over both corners. Setup and hold here are the
# worst of every check of their kind, reset pins included, and recovery and
# removal are the reset pins alone.
set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set reset_report [file join $::env(REPORTS_DIR) 6_reset_paths.rpt]
set out [open $report w]
foreach corner {WC BC} {
  foreach {check path_delay} {setup max hold min} {
    set worst [sta::worst_slack -scene $corner -$path_delay]
    set total [sta::total_negative_slack -scene $corner -$path_delay]
    puts $out "$check worst slack $corner [format %.1f $worst]"
    puts $out "$check total negative slack $corner [format %.1f $total]"
  }
}

# RESET PINS
# Every asynchronous reset or set pin that is not tied off must carry a
# recovery and a removal check. A pin left untimed, for example by a false
# path, shows as a count below the number of reset pins.
proc tied_off {pin} {
  set drivers [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
  if {[llength $drivers] == 0} {
    return 0
  }
  foreach driver $drivers {
    if {![string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
      return 0
    }
  }
  return 1
}

set reset_pins 0
foreach pin [get_pins -hierarchical -filter "name == RESETN || name == SETN"] {
  if {![tied_off $pin]} {
    incr reset_pins
  }
}
puts $out "reset pins $reset_pins"

# One path per endpoint in the asynchronous group gives the worst slack, the
# total negative slack and the number of timed reset pins.
foreach corner {WC BC} {
  foreach {check path_delay} {recovery max removal min} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $path_delay -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1]
    set worst {}
    set total 0.0
    foreach end $ends {
      set slack [$end slack]
      if {$worst eq {} || $slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        set total [expr {$total + $slack}]
      }
    }
    puts $out "$check endpoints $corner [llength $ends]"
    if {$worst ne {}} {
      puts $out "$check worst slack $corner [sta::format_time $worst 1]"
      puts $out "$check total negative slack $corner [sta::format_time $total 1]"
    }
  }
}
close $out

# FAILING PATHS
foreach corner {WC BC} {
  foreach path_delay {max min} {
    report_checks -path_delay $path_delay -scenes $corner -slack_max 0 -group_path_count 50 \
      -endpoint_path_count 1 -format summary >> $report
  }
}

# WORST RESET PATHS
foreach corner {WC BC} {
  foreach path_delay {max min} {
    report_checks -path_group asynchronous -path_delay $path_delay -scenes $corner \
      -group_path_count 3 -endpoint_path_count 1 -fields {slew cap fanout} -digits 1 >> $reset_report
  }
}
