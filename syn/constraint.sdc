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

# The block's rst_n only enters hfh_reset_sync, so its rising edge releases
# only the synchronizer's two flops. The first can go metastable, which is what
# the second is for, and the second still takes a 0 at that edge. The port's
# path through the synchronizer's output gate only asserts the reset. The
# release from the second flop carries no exception in this file, and the unit
# layouts time it as recovery and removal.
set_false_path -from [get_ports rst_n]
