# Setup at the slow corner and hold at the fast corner, after routing. The
# flow's own figures are the worst over both corners.
set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set out [open $report w]
puts $out "setup worst slack WC [format %.1f [sta::worst_slack -scene WC -max]]"
puts $out "setup total negative slack WC [format %.1f [sta::total_negative_slack -scene WC -max]]"
puts $out "hold worst slack BC [format %.1f [sta::worst_slack -scene BC -min]]"
puts $out "hold total negative slack BC [format %.1f [sta::total_negative_slack -scene BC -min]]"
close $out

# FAILING PATHS
report_checks -path_delay max -scenes WC -slack_max 0 -group_path_count 50 -endpoint_path_count 1 \
  -format summary >> $report
report_checks -path_delay min -scenes BC -slack_max 0 -group_path_count 50 -endpoint_path_count 1 \
  -format summary >> $report
