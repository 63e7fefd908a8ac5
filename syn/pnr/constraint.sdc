current_design $::env(DESIGN_NAME)

# The flow takes the period for its mapping from a variable of this name.
set clk_period 2993
set short_delay [expr {0.2 * $clk_period}] ;# a flop and a few gates on the far side
set long_delay [expr {0.4 * $clk_period}]  ;# deep logic on the far side, or a block port
set min_input_delay 20                       ;# clock to output of a flop at the fast corner
set macro_min_input_delay 218                ;# clock to output of the frame buffer macros
set min_output_delay 0

create_clock -name core_clock -period $clk_period [get_ports clk]

# Port delays refer to the clock at one of the unit's own flops, because the
# neighbouring units sit on the same balanced tree. Their flops then see the
# insertion delay of this unit's tree at each corner once clocks propagate.
# A virtual clock with a fixed latency loses that latency when the flow
# propagates every clock, and inputs into macros then fail hold by the whole
# insertion delay.
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match *DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
if {[llength $flop_clock_pins] == 0} {
  error "$::env(DESIGN_NAME) has no flop to refer its port delays to"
}
set reference [list -clock core_clock -reference_pin [get_pins [lindex [lsort $flop_clock_pins] 0]]]

proc unit_ports {variable} {
  set ports {}
  foreach pattern $::env($variable) {
    set matched [get_ports $pattern]
    if {[llength $matched] == 0} {
      error "$variable: no port of $::env(DESIGN_NAME) matches $pattern"
    }
    lappend ports {*}$matched
  }
  return $ports
}

# MINIMUM DELAYS
set_input_delay {*}$reference -min $min_input_delay [all_inputs -no_clocks]
set_output_delay {*}$reference -min $min_output_delay [all_outputs]

set macro_inputs [unit_ports HFH_MACRO_INPUTS]
if {[llength $macro_inputs]} {
  set_input_delay {*}$reference -min $macro_min_input_delay $macro_inputs
}

# MAXIMUM DELAYS
set_input_delay {*}$reference -max $short_delay [all_inputs -no_clocks]
set_output_delay {*}$reference -max $short_delay [all_outputs]

set long_inputs [unit_ports HFH_LONG_INPUTS]
if {[llength $long_inputs]} {
  set_input_delay {*}$reference -max $long_delay $long_inputs
}
set long_outputs [unit_ports HFH_LONG_OUTPUTS]
if {[llength $long_outputs]} {
  set_output_delay {*}$reference -max $long_delay $long_outputs
}

# A unit's rst_n is the synchronized reset of hfh_top, released by a flop of
# hfh_reset_sync, so its release is timed here as recovery and removal. It
# leaves hfh_reset_sync as one net to every unit in the block, so its top-level
# buffer tree gets the long maximum delay.
set reset_port [get_ports rst_n]
if {[llength $reset_port] == 0} {
  error "$::env(DESIGN_NAME) has no rst_n port"
}
set_input_delay {*}$reference -max $long_delay $reset_port
