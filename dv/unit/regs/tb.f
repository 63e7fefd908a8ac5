rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_regs_event_fifo.sv
rtl/hfh_regs_counter_bank.sv
rtl/hfh_regs_counters.sv
rtl/hfh_regs_table_check.sv
rtl/hfh_regs_table.sv
rtl/hfh_regs_config.sv
rtl/hfh_regs_flow.sv
rtl/hfh_regs_flow_files.sv
rtl/hfh_regs.sv
rtl/assert/hfh_regs_assert.sv
dv/unit/regs/tb.sv
