-f rtl/hfh_default.f
rtl/assert/hfh_bfp_assert.sv
rtl/assert/hfh_bfp_decompress_assert.sv
rtl/assert/hfh_cpri_rx_framer_assert.sv
rtl/assert/hfh_cpri_tx_mapper_assert.sv
rtl/assert/hfh_cw_tunnel_dl_assert.sv
rtl/assert/hfh_cw_tunnel_ul_assert.sv
rtl/assert/hfh_page_buffer_assert.sv
rtl/assert/hfh_playout_assert.sv
rtl/assert/hfh_regs_assert.sv
rtl/assert/hfh_rx_parser_assert.sv
rtl/assert/hfh_timing_assert.sv
rtl/assert/hfh_tx_scheduler_assert.sv
rtl/assert/hfh_ul_demapper_assert.sv
rtl/assert/hfh_ul_packetizer_assert.sv
rtl/assert/hfh_top_cover.sv
rtl/assert/hfh_ul_ring_assert.sv
-f dv/env/hfh_env.f
+incdir+dv/tests
dv/top/cw/cw_tests_pkg.sv
dv/top/tb.sv
