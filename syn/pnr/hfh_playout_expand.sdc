current_design hfh_playout_expand

set clock_period 2993
set short_delay [expr {0.2 * $clock_period}] ;# a flop and a few gates on the far side
set long_delay [expr {0.4 * $clock_period}]  ;# deep logic on the far side, or a block port
set min_input_delay 20
set min_output_delay 0

create_clock -name core_clock -period $clock_period [get_ports clk]

# MINIMUM DELAYS
set_input_delay -clock core_clock -min $min_input_delay [all_inputs -no_clocks]
set_output_delay -clock core_clock -min $min_output_delay [all_outputs]

# MAXIMUM DELAYS
set_input_delay -clock core_clock -max $short_delay [all_inputs -no_clocks]
set_output_delay -clock core_clock -max $short_delay [all_outputs]

# MERGER
# The merger computes its pops from the placed pieces with row arithmetic in the same cycle.
set_input_delay -clock core_clock -max $long_delay [get_ports mg_ex_pop*]
set_output_delay -clock core_clock -max $long_delay [get_ports {ex_mg_valid* ex_mg_placed*}]

set_false_path -from [get_ports rst_n]
