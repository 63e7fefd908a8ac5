rtl/hfh_pkg.sv
dv/env/hfh_flow_cfg_pkg.sv
rtl/hfh_playout_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_playout_fifo.sv
rtl/hfh_playout_ram_fifo.sv
rtl/hfh_playout_walker.sv
rtl/hfh_playout_cutter.sv
rtl/hfh_playout_lane.sv
rtl/hfh_bfp_decompress.sv
rtl/hfh_playout_expand.sv
rtl/hfh_playout_merger.sv
rtl/hfh_playout.sv
rtl/hfh_dl_frame_buffer.sv
rtl/hfh_cpri_tx_mapper.sv
rtl/hfh_dl_transmit.sv
rtl/hfh_timing.sv
rtl/assert/hfh_playout_assert.sv
rtl/assert/hfh_bfp_decompress_assert.sv
rtl/assert/hfh_cpri_tx_mapper_assert.sv
rtl/assert/hfh_timing_assert.sv
dv/unit/playout/tb.sv
