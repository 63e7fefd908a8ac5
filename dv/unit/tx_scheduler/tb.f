rtl/hfh_pkg.sv
rtl/hfh_tx_scheduler_pkg.sv
dv/env/hfh_flow_cfg_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_tx_scheduler_select.sv
rtl/hfh_tx_scheduler_walker.sv
rtl/hfh_tx_scheduler_pick.sv
rtl/hfh_tx_scheduler_queue.sv
rtl/hfh_tx_scheduler.sv
rtl/assert/hfh_tx_scheduler_assert.sv
dv/unit/tx_scheduler/tb.sv
