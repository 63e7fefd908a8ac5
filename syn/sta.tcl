# Setup timing of the synthesized netlist at the slow corner, data pins only
# because resets are unbuffered before placement.
set netlist $::env(HFH_NETLIST)
set report $::env(HFH_STA_REPORT)

foreach lib $::env(HFH_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
link_design hfh_top
read_sdc $::env(HFH_SDC)

# The reset tree is built at placement, so reset pins are left out here
set_false_path -to [get_pins -hierarchical -filter "name =~ RESETN || name =~ SETN"]

report_worst_slack -max -digits 1 > $report
report_tns -digits 1 >> $report
set out [open $report a]
puts $out "failing endpoints [sta::endpoint_violation_count max]"
close $out

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $report.paths
