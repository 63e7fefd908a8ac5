# Setup and hold at both corners after routing. The flow's own figures are the
# worst over both corners.
set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set out [open $report w]
foreach corner {WC BC} {
  foreach {check path_delay} {setup max hold min} {
    set worst [sta::worst_slack -scene $corner -$path_delay]
    set total [sta::total_negative_slack -scene $corner -$path_delay]
    puts $out "$check worst slack $corner [format %.1f $worst]"
    puts $out "$check total negative slack $corner [format %.1f $total]"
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
