# 334.08 MHz, 87 cycles per CPRI basic frame; ASAP7 times are in picoseconds
current_design hfh_top

set clock_period 2993
set io_max_fraction 0.4
set io_min_delay 20

create_clock -name core_clock -period $clock_period [get_ports clk]

set_input_delay -clock core_clock -max [expr {$clock_period * $io_max_fraction}] [all_inputs -no_clocks]
set_input_delay -clock core_clock -min $io_min_delay [all_inputs -no_clocks]
set_output_delay -clock core_clock -max [expr {$clock_period * $io_max_fraction}] [all_outputs]
set_output_delay -clock core_clock -min $io_min_delay [all_outputs]

# The block's rst_n only enters hfh_reset_sync. A rising edge on it releases no
# flop, because the synchronized reset rises two clock edges later from the
# synchronizer's own flop, and the port's path through the synchronizer's
# output gate only asserts the reset. The release from that flop carries no
# exception, and the unit layouts time it as recovery and removal.
set_false_path -from [get_ports rst_n]
