rtl/hfh_pkg.sv
dv/env/hfh_flow_cfg_pkg.sv
rtl/hfh_ram_sp.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_pool_queue.sv
rtl/hfh_pool_rmw.sv
rtl/hfh_pool_bank.sv
rtl/hfh_pool_array.sv
rtl/hfh_pool_dl_map.sv
rtl/hfh_pool_valid.sv
rtl/hfh_pool_sweep.sv
rtl/hfh_pool_flush.sv
rtl/hfh_page_buffer.sv
rtl/assert/hfh_page_buffer_assert.sv
dv/unit/page_buffer/tb.sv
