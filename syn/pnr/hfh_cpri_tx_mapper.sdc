current_design hfh_cpri_tx_mapper

set clock_period 2993
set short_delay [expr {0.2 * $clock_period}] ;# a flop and a few gates on the far side
set long_delay [expr {0.4 * $clock_period}]  ;# deep logic on the far side, or a block port
set min_input_delay 20                       ;# clock to output of a flop at the fast corner
set min_output_delay 0

create_clock -name core_clock -period $clock_period [get_ports clk]

# Port delays refer to a virtual clock with the insertion delay of a unit's
# own clock tree at the fast corner, because the neighbouring units sit on the
# same balanced tree. Against the ideal clock every input would fail hold by
# the whole insertion delay.
create_clock -name io_clock -period $clock_period
set_clock_latency 80 [get_clocks io_clock]

# MINIMUM DELAYS
set_input_delay -clock io_clock -min $min_input_delay [all_inputs -no_clocks]
set_output_delay -clock io_clock -min $min_output_delay [all_outputs]

# MAXIMUM DELAYS
set_input_delay -clock io_clock -max $short_delay [all_inputs -no_clocks]
set_output_delay -clock io_clock -max $short_delay [all_outputs]

# FRAME BUFFER READ DATA
# Read data comes straight from the frame buffer macros, whose clock to output is 218 ps.
set_input_delay -clock io_clock -min 218 [get_ports fb_tx_rd_rsp_data*]

# CPRI TRANSMIT PORTS
set_output_delay -clock io_clock -max $long_delay [get_ports hfh_pcs_tx_*]

set_false_path -from [get_ports rst_n]
