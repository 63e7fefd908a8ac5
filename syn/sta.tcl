# Setup timing of the synthesized netlist at the slow corner, data pins only.
set netlist $::env(HFH_NETLIST)
set report $::env(HFH_STA_REPORT)

foreach lib $::env(HFH_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
link_design hfh_top
read_sdc $::env(HFH_SDC)

# Reset pins are left out because before placement the synchronized reset is
# one unbuffered net to every reset flop of the block. Its delay and slew here
# are nanoseconds, far off the library tables, and say nothing about the
# buffered tree. Recovery and removal are timed in the unit layouts instead, where each
# unit takes the synchronized reset as an input from a flop.
set reset_pins [get_pins -hierarchical -filter "name =~ RESETN || name =~ SETN"]
if {[llength $reset_pins] == 0} {
  error "no reset pins found in $netlist"
}
set_false_path -to $reset_pins

report_worst_slack -max -digits 1 > $report
report_tns -digits 1 >> $report
set out [open $report a]
puts $out "failing endpoints [sta::endpoint_violation_count max]"
puts $out "reset pins left out [llength $reset_pins]"
close $out

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $report.paths
