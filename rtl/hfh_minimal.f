rtl/hfh_pkg.sv
rtl/hfh_playout_pkg.sv
rtl/hfh_rx_parser_pkg.sv
rtl/hfh_tx_scheduler_pkg.sv
rtl/hfh_cpri_rx_framer.sv
rtl/hfh_cpri_tx_mapper.sv
rtl/hfh_dl_frame_buffer.sv
rtl/hfh_dl_transmit.sv
rtl/hfh_page_buffer.sv
rtl/hfh_playout.sv
rtl/hfh_playout_cutter.sv
rtl/hfh_playout_fifo.sv
rtl/hfh_playout_ram_fifo.sv
rtl/hfh_playout_lane.sv
rtl/hfh_playout_merger.sv
rtl/hfh_playout_walker.sv
rtl/hfh_pool_array.sv
rtl/hfh_pool_bank.sv
rtl/hfh_pool_dl_map.sv
rtl/hfh_pool_flush.sv
rtl/hfh_pool_queue.sv
rtl/hfh_pool_rmw.sv
rtl/hfh_pool_sweep.sv
rtl/hfh_pool_valid.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_ram_sp.sv
rtl/hfh_regs.sv
rtl/hfh_regs_config.sv
rtl/hfh_regs_flow.sv
rtl/hfh_regs_flow_files.sv
rtl/hfh_regs_counters.sv
rtl/hfh_regs_event_fifo.sv
rtl/hfh_regs_table.sv
rtl/hfh_regs_table_check.sv
rtl/hfh_reset_sync.sv
rtl/hfh_rx_parser.sv
rtl/hfh_rx_parser_check.sv
rtl/hfh_rx_parser_commit.sv
rtl/hfh_rx_parser_frame.sv
rtl/hfh_rx_parser_ingress.sv
rtl/hfh_rx_parser_walker.sv
rtl/hfh_rx_parser_writer.sv
rtl/hfh_timing.sv
rtl/hfh_tx_scheduler.sv
rtl/hfh_tx_scheduler_pick.sv
rtl/hfh_tx_scheduler_queue.sv
rtl/hfh_tx_scheduler_select.sv
rtl/hfh_tx_scheduler_walker.sv
rtl/hfh_ul_demapper.sv
rtl/hfh_ul_demapper_appender.sv
rtl/hfh_ul_demapper_lane.sv
rtl/hfh_ul_packetizer.sv
rtl/hfh_ul_packetizer_realign.sv
rtl/hfh_regs_counter_bank.sv
rtl/hfh_top.sv
