// Hillstar-FH CPRI to eCPRI fronthaul gateway.
module hfh_top
  import hfh_pkg::*;
#(
  parameter bit HFH_COMPRESSION = 1'b1,
  parameter bit HFH_CW_TUNNEL   = 1'b1
) (
  input  logic                             clk,
  input  logic                             rst_n,

  // CPRI RECEIVE
  input  logic [NUM_PORTS-1:0]             pcs_hfh_rx_valid,
  input  logic [NUM_PORTS-1:0][BEAT_W-1:0] pcs_hfh_rx_data,
  input  logic [NUM_PORTS-1:0]             pcs_hfh_rx_bf_start,
  input  logic [NUM_PORTS-1:0][Z_W-1:0]    pcs_hfh_rx_z,
  input  logic [NUM_PORTS-1:0][X_W-1:0]    pcs_hfh_rx_x,
  input  logic [NUM_PORTS-1:0]             pcs_hfh_rx_sync,

  // CPRI TRANSMIT
  output logic [NUM_PORTS-1:0]             hfh_pcs_tx_valid,
  output logic [NUM_PORTS-1:0][BEAT_W-1:0] hfh_pcs_tx_data,
  output logic [NUM_PORTS-1:0]             hfh_pcs_tx_bf_start,
  output logic [NUM_PORTS-1:0][Z_W-1:0]    hfh_pcs_tx_z,
  output logic [NUM_PORTS-1:0][X_W-1:0]    hfh_pcs_tx_x,

  // ETHERNET TRANSMIT
  output logic                             hfh_mac_tx_tvalid,
  input  logic                             mac_hfh_tx_tready,
  output logic [AXIS_W-1:0]                hfh_mac_tx_tdata,
  output logic [AXIS_KEEP_W-1:0]           hfh_mac_tx_tkeep,
  output logic                             hfh_mac_tx_tlast,

  // ETHERNET RECEIVE
  input  logic                             mac_hfh_rx_tvalid,
  output logic                             hfh_mac_rx_tready,
  input  logic [AXIS_W-1:0]                mac_hfh_rx_tdata,
  input  logic [AXIS_KEEP_W-1:0]           mac_hfh_rx_tkeep,
  input  logic                             mac_hfh_rx_tlast,
  input  logic                             mac_hfh_rx_tuser,

  // TIMING
  input  logic                             tu_hfh_rf_start,
  input  logic [RFN_W-1:0]                 tu_hfh_rfn,

  // APB
  input  logic                             apb_hfh_psel,
  input  logic                             apb_hfh_penable,
  input  logic                             apb_hfh_pwrite,
  input  logic [APB_ADDR_W-1:0]            apb_hfh_paddr,
  input  logic [APB_DATA_W-1:0]            apb_hfh_pwdata,
  output logic [APB_DATA_W-1:0]            hfh_apb_prdata,
  output logic                             hfh_apb_pready,
  output logic                             hfh_apb_pslverr,
  output logic                             hfh_irq
);

  localparam int unsigned NUM_UL_LANES = 2;
  localparam int unsigned NUM_DL_LANES = 2;
  localparam int unsigned NUM_FLOW_EVT = 8;
  localparam int unsigned NUM_GLOBAL_EVT = 12;

  // RESET
  logic rst_n_sync;

  hfh_reset_sync u_reset_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_sync (rst_n_sync)
  );

  // CONFIGURATION AND STATUS
  hfh_eth_cfg_t                                  regs_eth_cfg;
  hfh_port_cfg_t    [NUM_PORTS-1:0]              regs_port_cfg;
  hfh_table_sel_t   [NUM_PORTS-1:0]              regs_ul_table_sel;
  hfh_table_range_t [1:0][NUM_PORTS-1:0]         regs_dl_range;
  hfh_table_sel_t   [NUM_PORTS-1:0]              regs_dl_table_sel;
  logic                                          regs_ul_stop;
  logic                                          regs_ul_clear;
  logic                                          regs_dl_clear;
  hfh_flow_evt_t    [NUM_FLOW_EVT-1:0]           flow_evt;
  /* verilator lint_off UNUSEDSIGNAL */  // only the scheduler throttles on its counter queue
  logic             [NUM_FLOW_EVT-1:0]           regs_flow_evt_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  hfh_global_evt_t  [NUM_GLOBAL_EVT-1:0]         global_evt;

  // TIME
  hfh_time_t                                     tim_local_time;
  hfh_port_time_t   [NUM_PORTS-1:0]              tim_tx_port_time;
  logic             [NUM_PORTS-1:0]              tim_tx_renumber;

  // UPLINK
  logic             [NUM_PORTS-1:0]              fr_pb_wr_valid;
  logic             [NUM_PORTS-1:0]              pb_fr_wr_ready;
  hfh_pool_wr_t     [NUM_PORTS-1:0]              fr_pb_wr;
  logic             [NUM_PORTS-1:0]              pb_fr_wr_done;
  logic             [NUM_PORTS-1:0]              fr_sch_bf_done_valid;
  hfh_ul_bf_done_t  [NUM_PORTS-1:0]              fr_sch_bf_done;
  logic             [NUM_PORTS-1:0][UL_RING_MAX-1:0] fr_sch_ring_good;
  logic             [NUM_PORTS-1:0][UL_BFCNT_W-1:0] fr_sch_next_count;
  logic             [NUM_PORTS-1:0]              sch_fr_protect_valid;
  logic             [NUM_PORTS-1:0][UL_BFCNT_W-1:0] sch_fr_protect_count;
  logic             [UL_STAMP_W-1:0]             sch_fr_tick;
  logic             [NUM_PORTS-1:0]              fr_regs_rf_start;
  logic             [NUM_PORTS-1:0][RFN_W-1:0]   fr_regs_rfn;
  logic             [NUM_PORTS-1:0]              fr_regs_in_sync;
  logic             [NUM_PORTS-1:0]              dm_fr_protect_valid;
  logic             [NUM_PORTS-1:0][UL_BFCNT_W-1:0] dm_fr_protect_count;
  logic             [NUM_PORTS-1:0]              fr_tn_cw_valid;
  hfh_cw_word_t     [NUM_PORTS-1:0]              fr_tn_cw;

  logic                                          sch_dm_pick_valid;
  logic                                          dm_sch_pick_ready;
  hfh_ul_pick_t                                  sch_dm_pick;
  logic                                          dm_sch_idle;
  logic                                          pk_sch_room;
  logic             [UL_TICK_W-1:0]              sch_pk_tick;

  logic             [NUM_UL_LANES-1:0]           dm_pb_rd_valid;
  logic             [NUM_UL_LANES-1:0]           pb_dm_rd_ready;
  hfh_pool_addr_t   [NUM_UL_LANES-1:0]           dm_pb_rd_addr;
  logic             [NUM_UL_LANES-1:0]           pb_dm_rd_rsp_valid;
  logic             [NUM_UL_LANES-1:0][ROW_W-1:0] pb_dm_rd_rsp_data;

  logic                                          dm_cp_desc_valid;
  logic                                          cp_dm_desc_ready;
  hfh_ul_pick_t                                  dm_cp_desc;
  logic                                          dm_cp_data_valid;
  logic                                          cp_dm_data_ready;
  hfh_msg_beat_t                                 dm_cp_data;
  logic                                          dm_pk_desc_valid;
  logic                                          pk_dm_desc_ready;
  hfh_ul_pick_t                                  dm_pk_desc;
  logic                                          dm_pk_data_valid;
  logic                                          pk_dm_data_ready;
  hfh_msg_beat_t                                 dm_pk_data;
  logic                 [                   5:0] cp_pk_held_beats;  // beats still inside the compressor
  logic                                          pk_regs_idle;

  // CONTROL-WORD TUNNEL
  hfh_cw_cfg_t      [NUM_PORTS-1:0]              regs_cw_cfg;
  logic             [NUM_PORTS-1:0]              tn_sch_cw_due;
  hfh_ul_pick_t     [NUM_PORTS-1:0]              tn_sch_cw_pick;
  logic             [NUM_PORTS-1:0]              sch_tn_cw_taken;
  logic                                          dm_tn_rd_valid;
  logic                                          tn_dm_rd_ready;
  logic             [PORT_W-1:0]                 dm_tn_rd_port;
  logic                                          tn_dm_data_valid;
  logic                                          dm_tn_data_ready;
  hfh_msg_beat_t                                 tn_dm_data;
  logic                                          rp_tn_cw_valid;
  logic                                          tn_rp_cw_ready;
  hfh_cw_rx_beat_t                               rp_tn_cw;
  logic                                          rp_tn_frame_valid;
  logic                                          rp_tn_frame_good;
  hfh_cw_tx_t       [NUM_PORTS-1:0]              tn_tm_cw;

  // DOWNLINK
  logic                                          rp_pb_wr_valid;
  logic                                          pb_rp_wr_ready;
  hfh_ring_wr_t                                  rp_pb_wr;
  logic                                          pb_rp_wr_done;
  logic                                          pb_rp_wr_nopage;
  logic                                          rp_pb_vq_valid;
  logic                                          pb_rp_vq_ready;
  logic             [FLOW_W-1:0]                 rp_pb_vq_flow;
  logic             [MSG_SLOT_W-1:0]             rp_pb_vq_slot;
  logic                                          pb_rp_vq_rsp_valid;
  logic                                          pb_rp_vq_rsp_set;
  logic                                          rp_pb_commit_valid;
  logic                                          pb_rp_commit_ready;
  hfh_commit_t                                   rp_pb_commit;
  logic                                          pb_rp_commit_rsp_valid;
  hfh_commit_result_e                            pb_rp_commit_rsp_result;
  hfh_bf_pos_t      [NUM_PORTS-1:0]              pb_rp_swept_pos;
  logic             [NUM_PORTS-1:0]              pb_rp_port_restart;
  logic             [NUM_FLOWS-1:0]              pb_rp_flow_busy;

  logic                                          pl_pb_vchk_valid;
  logic                                          pb_pl_vchk_ready;
  logic             [FLOW_W-1:0]                 pl_pb_vchk_flow;
  logic             [MSG_SLOT_W-1:0]             pl_pb_vchk_slot;
  logic                                          pb_pl_vchk_rsp_valid;
  logic                                          pb_pl_vchk_rsp_set;
  logic             [NUM_DL_LANES-1:0]           pl_pb_rd_valid;
  logic             [NUM_DL_LANES-1:0]           pb_pl_rd_ready;
  hfh_ring_addr_t   [NUM_DL_LANES-1:0]           pl_pb_rd_addr;
  logic             [NUM_DL_LANES-1:0]           pb_pl_rd_rsp_valid;
  logic             [NUM_DL_LANES-1:0][ROW_W-1:0] pb_pl_rd_rsp_data;
  hfh_bf_pos_t      [NUM_PORTS-1:0]              pl_play_pos;
  hfh_bf_pos_t      [NUM_PORTS-1:0]              pl_pb_release_pos;
  logic                                          pb_busy;
  logic                                          pb_init_busy;
  logic             [NUM_FLOWS-1:0]              pb_regs_flow_busy;
  logic             [PAGE_W:0]                   pb_regs_free_pages;

  // REGISTERS
  // Flow read ports, the downlink ones unused until their readers move over
  hfh_ul_flow_ctl_t    [NUM_FLOWS-1:0]                   regs_ul_flow_ctl;
  hfh_ul_flow_fmt_t    [UL_FMT_READERS-1:0]              regs_sch_ul_fmt;
  hfh_ul_flow_offset_t                                   regs_sch_ul_offset;
  /* verilator lint_off UNUSEDSIGNAL */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  hfh_dl_flow_ctl_t    [NUM_FLOWS-1:0]                   regs_dl_flow_ctl;
  hfh_dl_flow_fmt_t    [DL_FMT_READERS-1:0]              regs_dl_fmt;
  logic                [NUM_FLOWS-1:0][MAP_W-1:0]        regs_dl_map_base;
  hfh_table_entry_t                                      regs_pl_table_entry;
`pragma diagnostic pop
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [UL_FMT_READERS-1:0]              sch_regs_ul_fmt_req;
  logic                [UL_FMT_READERS-1:0][FLOW_W-1:0]  sch_regs_ul_fmt_flow;
  logic                                                  sch_regs_ul_offset_req;
  logic                                                  sch_regs_ul_offset_copy;
  logic                [FLOW_W-1:0]                      sch_regs_ul_offset_flow;
  logic                [DL_FMT_READERS-1:0]              dl_regs_fmt_req;
  logic                [DL_FMT_READERS-1:0][FLOW_W-1:0]  dl_regs_fmt_flow;
  logic                                                  pl_regs_table_req;
  logic                                                  pl_regs_table_copy;
  logic                [TABLE_IDX_W-1:0]                 pl_regs_table_index;


  hfh_regs #(
    .COMPRESSION (HFH_COMPRESSION),
    .CW_TUNNEL   (HFH_CW_TUNNEL)
  ) u_regs (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .apb_hfh_psel        (apb_hfh_psel),
    .apb_hfh_penable     (apb_hfh_penable),
    .apb_hfh_pwrite      (apb_hfh_pwrite),
    .apb_hfh_paddr       (apb_hfh_paddr),
    .apb_hfh_pwdata      (apb_hfh_pwdata),
    .hfh_apb_prdata      (hfh_apb_prdata),
    .hfh_apb_pready      (hfh_apb_pready),
    .hfh_apb_pslverr     (hfh_apb_pslverr),
    .hfh_irq             (hfh_irq),
    .regs_eth_cfg        (regs_eth_cfg),
    .regs_port_cfg       (regs_port_cfg),
    .regs_cw_cfg         (regs_cw_cfg),
    .regs_ul_table_sel   (regs_ul_table_sel),
    .regs_dl_range       (regs_dl_range),
    .regs_dl_table_sel   (regs_dl_table_sel),
    .regs_ul_flow_ctl        (regs_ul_flow_ctl),
    .sch_regs_ul_fmt_req     (sch_regs_ul_fmt_req),
    .sch_regs_ul_fmt_flow    (sch_regs_ul_fmt_flow),
    .regs_sch_ul_fmt         (regs_sch_ul_fmt),
    .sch_regs_ul_offset_req  (sch_regs_ul_offset_req),
    .sch_regs_ul_offset_copy (sch_regs_ul_offset_copy),
    .sch_regs_ul_offset_flow (sch_regs_ul_offset_flow),
    .regs_sch_ul_offset      (regs_sch_ul_offset),
    .regs_dl_flow_ctl        (regs_dl_flow_ctl),
    .dl_regs_fmt_req         (dl_regs_fmt_req),
    .dl_regs_fmt_flow        (dl_regs_fmt_flow),
    .regs_dl_fmt             (regs_dl_fmt),
    .regs_dl_map_base        (regs_dl_map_base),
    .pl_regs_table_req       (pl_regs_table_req),
    .pl_regs_table_copy      (pl_regs_table_copy),
    .pl_regs_table_index     (pl_regs_table_index),
    .regs_pl_table_entry     (regs_pl_table_entry),
    .regs_ul_stop        (regs_ul_stop),
    .regs_ul_clear       (regs_ul_clear),
    .regs_dl_clear       (regs_dl_clear),
    .sch_regs_pick_valid (sch_dm_pick_valid),
    .dm_regs_idle        (dm_sch_idle),
    .dm_regs_desc_valid  (dm_pk_desc_valid),
    .pk_regs_idle        (pk_regs_idle),
    .pb_regs_busy        (pb_busy),
    .pb_regs_flow_busy   (pb_regs_flow_busy),
    .pb_regs_free_pages  (pb_regs_free_pages),
    .fr_regs_rf_start    (fr_regs_rf_start),
    .fr_regs_rfn         (fr_regs_rfn),
    .fr_regs_in_sync     (fr_regs_in_sync),
    .tim_tx_port_time    (tim_tx_port_time),
    .flow_evt            (flow_evt),
    .regs_flow_evt_ready (regs_flow_evt_ready),
    .global_evt          (global_evt)
  );

  // TIMING
  hfh_timing u_timing (
    .clk              (clk),
    .rst_n            (rst_n_sync),
    .tu_hfh_rf_start  (tu_hfh_rf_start),
    .tu_hfh_rfn       (tu_hfh_rfn),
    .regs_port_cfg    (regs_port_cfg),
    .tim_local_time   (tim_local_time),
    .tim_tx_port_time (tim_tx_port_time),
    .tim_tx_renumber  (tim_tx_renumber),
    .tim_regs_evt     (global_evt[4])
  );

  // UPLINK
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rx_framer
    hfh_cpri_rx_framer #(
      .PORT (port)
    ) u_rx_framer (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .pcs_hfh_rx_valid     (pcs_hfh_rx_valid[port]),
      .pcs_hfh_rx_data      (pcs_hfh_rx_data[port]),
      .pcs_hfh_rx_bf_start  (pcs_hfh_rx_bf_start[port]),
      .pcs_hfh_rx_z         (pcs_hfh_rx_z[port]),
      .pcs_hfh_rx_x         (pcs_hfh_rx_x[port]),
      .pcs_hfh_rx_sync      (pcs_hfh_rx_sync[port]),
      .regs_port_cfg        (regs_port_cfg[port]),
      .regs_ul_stop         (regs_ul_stop),
      .regs_ul_clear        (regs_ul_clear),
      .pb_busy              (pb_init_busy),
      .fr_pb_wr_valid       (fr_pb_wr_valid[port]),
      .pb_fr_wr_ready       (pb_fr_wr_ready[port]),
      .fr_pb_wr             (fr_pb_wr[port]),
      .pb_fr_wr_done        (pb_fr_wr_done[port]),
      .fr_sch_bf_done_valid (fr_sch_bf_done_valid[port]),
      .fr_sch_bf_done       (fr_sch_bf_done[port]),
      .fr_sch_ring_good     (fr_sch_ring_good[port]),
      .fr_sch_next_count    (fr_sch_next_count[port]),
      .sch_fr_protect_valid (sch_fr_protect_valid[port]),
      .sch_fr_protect_count (sch_fr_protect_count[port]),
      .dm_fr_protect_valid  (dm_fr_protect_valid[port]),
      .dm_fr_protect_count  (dm_fr_protect_count[port]),
      .sch_fr_tick          (sch_fr_tick),
      .fr_tn_cw_valid       (fr_tn_cw_valid[port]),
      .fr_tn_cw             (fr_tn_cw[port]),
      .fr_regs_rf_start     (fr_regs_rf_start[port]),
      .fr_regs_rfn          (fr_regs_rfn[port]),
      .fr_regs_in_sync      (fr_regs_in_sync[port]),
      .fr_regs_evt          (global_evt[port])
    );
  end

  hfh_tx_scheduler u_tx_scheduler (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .regs_port_cfg        (regs_port_cfg),
    .regs_ul_flow_ctl     (regs_ul_flow_ctl),
    .regs_ul_table_sel    (regs_ul_table_sel),
    .sch_regs_ul_fmt_req  (sch_regs_ul_fmt_req),
    .sch_regs_ul_fmt_flow (sch_regs_ul_fmt_flow),
    .regs_sch_ul_fmt      (regs_sch_ul_fmt),
    .sch_regs_ul_offset_req  (sch_regs_ul_offset_req),
    .sch_regs_ul_offset_copy (sch_regs_ul_offset_copy),
    .sch_regs_ul_offset_flow (sch_regs_ul_offset_flow),
    .regs_sch_ul_offset      (regs_sch_ul_offset),
    .regs_ul_stop         (regs_ul_stop),
    .regs_ul_clear        (regs_ul_clear),
    .tim_local_time       (tim_local_time),
    .tu_hfh_rf_start      (tu_hfh_rf_start),
    .fr_sch_bf_done_valid (fr_sch_bf_done_valid),
    .fr_sch_bf_done       (fr_sch_bf_done),
    .fr_sch_ring_good     (fr_sch_ring_good),
    .fr_sch_next_count    (fr_sch_next_count),
    .sch_fr_protect_valid (sch_fr_protect_valid),
    .sch_fr_protect_count (sch_fr_protect_count),
    .sch_fr_tick          (sch_fr_tick),
    .sch_dm_pick_valid    (sch_dm_pick_valid),
    .dm_sch_pick_ready    (dm_sch_pick_ready),
    .sch_dm_pick          (sch_dm_pick),
    .dm_sch_idle          (dm_sch_idle),
    .pk_sch_room          (pk_sch_room),
    .tn_sch_cw_due        (tn_sch_cw_due),
    .tn_sch_cw_pick       (tn_sch_cw_pick),
    .sch_tn_cw_taken      (sch_tn_cw_taken),
    .sch_regs_evt         (flow_evt[0]),
    .sch_pk_tick          (sch_pk_tick),
    .regs_sch_evt_ready   (regs_flow_evt_ready[0])
  );

  hfh_ul_demapper u_ul_demapper (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .regs_ul_clear       (regs_ul_clear),
    .sch_dm_pick_valid   (sch_dm_pick_valid),
    .dm_sch_pick_ready   (dm_sch_pick_ready),
    .sch_dm_pick         (sch_dm_pick),
    .dm_sch_idle         (dm_sch_idle),
    .dm_pb_rd_valid      (dm_pb_rd_valid),
    .pb_dm_rd_ready      (pb_dm_rd_ready),
    .dm_pb_rd_addr       (dm_pb_rd_addr),
    .pb_dm_rd_rsp_valid  (pb_dm_rd_rsp_valid),
    .pb_dm_rd_rsp_data   (pb_dm_rd_rsp_data),
    .dm_fr_protect_valid (dm_fr_protect_valid),
    .dm_fr_protect_count (dm_fr_protect_count),
    .dm_tn_rd_valid      (dm_tn_rd_valid),
    .tn_dm_rd_ready      (tn_dm_rd_ready),
    .dm_tn_rd_port       (dm_tn_rd_port),
    .tn_dm_data_valid    (tn_dm_data_valid),
    .dm_tn_data_ready    (dm_tn_data_ready),
    .tn_dm_data          (tn_dm_data),
    .dm_pk_desc_valid    (dm_cp_desc_valid),
    .pk_dm_desc_ready    (cp_dm_desc_ready),
    .dm_pk_desc          (dm_cp_desc),
    .dm_pk_data_valid    (dm_cp_data_valid),
    .pk_dm_data_ready    (cp_dm_data_ready),
    .dm_pk_data          (dm_cp_data)
  );

  // The packetizer's dm_pk_* inputs come from the compressor when it is built.
  if (HFH_COMPRESSION) begin : g_compress
    hfh_bfp_compress u_bfp_compress (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .regs_ul_clear    (regs_ul_clear),
      .dm_cp_desc_valid (dm_cp_desc_valid),
      .cp_dm_desc_ready (cp_dm_desc_ready),
      .dm_cp_desc       (dm_cp_desc),
      .dm_cp_data_valid (dm_cp_data_valid),
      .cp_dm_data_ready (cp_dm_data_ready),
      .dm_cp_data       (dm_cp_data),
      .cp_pk_desc_valid (dm_pk_desc_valid),
      .pk_cp_desc_ready (pk_dm_desc_ready),
      .cp_pk_desc       (dm_pk_desc),
      .cp_pk_data_valid (dm_pk_data_valid),
      .pk_cp_data_ready (pk_dm_data_ready),
      .cp_pk_data       (dm_pk_data),
      .cp_pk_held_beats (cp_pk_held_beats)
    );
  end else begin : g_no_compress
    assign dm_pk_desc_valid = dm_cp_desc_valid;
    assign cp_dm_desc_ready = pk_dm_desc_ready;
    assign dm_pk_desc       = dm_cp_desc;
    assign dm_pk_data_valid = dm_cp_data_valid;
    assign cp_dm_data_ready = pk_dm_data_ready;
    assign dm_pk_data       = dm_cp_data;
    assign cp_pk_held_beats = '0;
  end

  hfh_ul_packetizer u_ul_packetizer (
    .clk               (clk),
    .rst_n             (rst_n_sync),
    .regs_eth_cfg      (regs_eth_cfg),
    .regs_ul_clear     (regs_ul_clear),
    .sch_pk_tick       (sch_pk_tick),
    .dm_pk_desc_valid  (dm_pk_desc_valid),
    .pk_dm_desc_ready  (pk_dm_desc_ready),
    .dm_pk_desc        (dm_pk_desc),
    .dm_pk_data_valid  (dm_pk_data_valid),
    .pk_dm_data_ready  (pk_dm_data_ready),
    .dm_pk_data        (dm_pk_data),
    .cp_pk_held_beats  (cp_pk_held_beats),
    .hfh_mac_tx_tvalid (hfh_mac_tx_tvalid),
    .mac_hfh_tx_tready (mac_hfh_tx_tready),
    .hfh_mac_tx_tdata  (hfh_mac_tx_tdata),
    .hfh_mac_tx_tkeep  (hfh_mac_tx_tkeep),
    .hfh_mac_tx_tlast  (hfh_mac_tx_tlast),
    .pk_sch_room        (pk_sch_room),
    .pk_regs_idle       (pk_regs_idle),
    .pk_regs_evt        (flow_evt[2]),
    .pk_regs_deadline_evt (flow_evt[1]),
    .regs_pk_evt_ready  (regs_flow_evt_ready[2]),
    .pk_regs_global_evt (global_evt[8])
  );

  // PAGE BUFFER
  hfh_page_buffer u_page_buffer (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .regs_port_cfg           (regs_port_cfg),
    .regs_dl_flow_ctl        (regs_dl_flow_ctl),
    .regs_dl_map_base        (regs_dl_map_base),
    .regs_dl_clear           (regs_dl_clear),
    .pb_regs_sweep_fmt_req   (dl_regs_fmt_req[DL_FMT_SWEEP]),
    .pb_regs_sweep_fmt_flow  (dl_regs_fmt_flow[DL_FMT_SWEEP]),
    .regs_pb_sweep_fmt       (regs_dl_fmt[DL_FMT_SWEEP]),
    .pb_regs_flush_fmt_req   (dl_regs_fmt_req[DL_FMT_FLUSH]),
    .pb_regs_flush_fmt_flow  (dl_regs_fmt_flow[DL_FMT_FLUSH]),
    .regs_pb_flush_fmt       (regs_dl_fmt[DL_FMT_FLUSH]),
    .tim_tx_renumber         (tim_tx_renumber),
    .fr_pb_wr_valid          (fr_pb_wr_valid),
    .pb_fr_wr_ready          (pb_fr_wr_ready),
    .fr_pb_wr                (fr_pb_wr),
    .pb_fr_wr_done           (pb_fr_wr_done),
    .dm_pb_rd_valid          (dm_pb_rd_valid),
    .pb_dm_rd_ready          (pb_dm_rd_ready),
    .dm_pb_rd_addr           (dm_pb_rd_addr),
    .pb_dm_rd_rsp_valid      (pb_dm_rd_rsp_valid),
    .pb_dm_rd_rsp_data       (pb_dm_rd_rsp_data),
    .rp_pb_wr_valid          (rp_pb_wr_valid),
    .pb_rp_wr_ready          (pb_rp_wr_ready),
    .rp_pb_wr                (rp_pb_wr),
    .pb_rp_wr_done           (pb_rp_wr_done),
    .pb_rp_wr_nopage         (pb_rp_wr_nopage),
    .rp_pb_vq_valid          (rp_pb_vq_valid),
    .pb_rp_vq_ready          (pb_rp_vq_ready),
    .rp_pb_vq_flow           (rp_pb_vq_flow),
    .rp_pb_vq_slot           (rp_pb_vq_slot),
    .pb_rp_vq_rsp_valid      (pb_rp_vq_rsp_valid),
    .pb_rp_vq_rsp_set        (pb_rp_vq_rsp_set),
    .rp_pb_commit_valid      (rp_pb_commit_valid),
    .pb_rp_commit_ready      (pb_rp_commit_ready),
    .rp_pb_commit            (rp_pb_commit),
    .pb_rp_commit_rsp_valid  (pb_rp_commit_rsp_valid),
    .pb_rp_commit_rsp_result (pb_rp_commit_rsp_result),
    .pb_rp_swept_pos         (pb_rp_swept_pos),
    .pb_rp_port_restart      (pb_rp_port_restart),
    .pb_rp_flow_busy         (pb_rp_flow_busy),
    .pl_pb_vchk_valid        (pl_pb_vchk_valid),
    .pb_pl_vchk_ready        (pb_pl_vchk_ready),
    .pl_pb_vchk_flow         (pl_pb_vchk_flow),
    .pl_pb_vchk_slot         (pl_pb_vchk_slot),
    .pb_pl_vchk_rsp_valid    (pb_pl_vchk_rsp_valid),
    .pb_pl_vchk_rsp_set      (pb_pl_vchk_rsp_set),
    .pl_pb_rd_valid          (pl_pb_rd_valid),
    .pb_pl_rd_ready          (pb_pl_rd_ready),
    .pl_pb_rd_addr           (pl_pb_rd_addr),
    .pb_pl_rd_rsp_valid      (pb_pl_rd_rsp_valid),
    .pb_pl_rd_rsp_data       (pb_pl_rd_rsp_data),
    .pl_pb_play_pos          (pl_play_pos),
    .pl_pb_release_pos       (pl_pb_release_pos),
    .pb_busy                 (pb_busy),
    .pb_init_busy            (pb_init_busy),
    .pb_regs_flow_busy       (pb_regs_flow_busy),
    .pb_regs_free_pages      (pb_regs_free_pages),
    .regs_pb_evt_ready       (regs_flow_evt_ready[3]),
    .pb_regs_flow_evt        (flow_evt[3]),
    .pb_regs_global_evt      (global_evt[5])
  );

  // DOWNLINK
  hfh_rx_parser #(
    .CW_TUNNEL (HFH_CW_TUNNEL)
  ) u_rx_parser (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .regs_eth_cfg            (regs_eth_cfg),
    .regs_dl_flow_ctl        (regs_dl_flow_ctl),
    .regs_dl_clear           (regs_dl_clear),
    .pb_busy                 (pb_busy),
    .rp_regs_check_fmt_req   (dl_regs_fmt_req[DL_FMT_CHECK]),
    .rp_regs_check_fmt_flow  (dl_regs_fmt_flow[DL_FMT_CHECK]),
    .regs_rp_check_fmt       (regs_dl_fmt[DL_FMT_CHECK]),
    .rp_regs_commit_fmt_req  (dl_regs_fmt_req[DL_FMT_COMMIT]),
    .rp_regs_commit_fmt_flow (dl_regs_fmt_flow[DL_FMT_COMMIT]),
    .regs_rp_commit_fmt      (regs_dl_fmt[DL_FMT_COMMIT]),
    .mac_hfh_rx_tvalid       (mac_hfh_rx_tvalid),
    .hfh_mac_rx_tready       (hfh_mac_rx_tready),
    .mac_hfh_rx_tdata        (mac_hfh_rx_tdata),
    .mac_hfh_rx_tkeep        (mac_hfh_rx_tkeep),
    .mac_hfh_rx_tlast        (mac_hfh_rx_tlast),
    .mac_hfh_rx_tuser        (mac_hfh_rx_tuser),
    .tim_tx_port_time        (tim_tx_port_time),
    .pl_rp_play_pos          (pl_play_pos),
    .pb_rp_swept_pos         (pb_rp_swept_pos),
    .pb_rp_port_restart      (pb_rp_port_restart),
    .pb_rp_flow_busy         (pb_rp_flow_busy),
    .rp_pb_wr_valid          (rp_pb_wr_valid),
    .pb_rp_wr_ready          (pb_rp_wr_ready),
    .rp_pb_wr                (rp_pb_wr),
    .pb_rp_wr_done           (pb_rp_wr_done),
    .pb_rp_wr_nopage         (pb_rp_wr_nopage),
    .rp_pb_vq_valid          (rp_pb_vq_valid),
    .pb_rp_vq_ready          (pb_rp_vq_ready),
    .rp_pb_vq_flow           (rp_pb_vq_flow),
    .rp_pb_vq_slot           (rp_pb_vq_slot),
    .pb_rp_vq_rsp_valid      (pb_rp_vq_rsp_valid),
    .pb_rp_vq_rsp_set        (pb_rp_vq_rsp_set),
    .rp_pb_commit_valid      (rp_pb_commit_valid),
    .pb_rp_commit_ready      (pb_rp_commit_ready),
    .rp_pb_commit            (rp_pb_commit),
    .pb_rp_commit_rsp_valid  (pb_rp_commit_rsp_valid),
    .pb_rp_commit_rsp_result (pb_rp_commit_rsp_result),
    .rp_tn_cw_valid          (rp_tn_cw_valid),
    .tn_rp_cw_ready          (tn_rp_cw_ready),
    .rp_tn_cw                (rp_tn_cw),
    .rp_tn_frame_valid       (rp_tn_frame_valid),
    .rp_tn_frame_good        (rp_tn_frame_good),
    .regs_rp_evt_ready       (regs_flow_evt_ready[5:4]),
    .rp_regs_flow_evt        (flow_evt[5:4]),
    .rp_regs_global_evt      (global_evt[7:6])
  );

  // Playout, downlink frame buffer and the four transmit mappers
  hfh_dl_transmit #(
    .COMPRESSION          (HFH_COMPRESSION)
  ) u_dl_transmit (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .regs_port_cfg        (regs_port_cfg),
    .regs_dl_flow_ctl     (regs_dl_flow_ctl),
    .regs_dl_range        (regs_dl_range),
    .regs_dl_table_sel    (regs_dl_table_sel),
    .regs_dl_clear        (regs_dl_clear),
    .tim_tx_port_time     (tim_tx_port_time),
    .tim_tx_renumber      (tim_tx_renumber),
    .pl_regs_fmt_req      (dl_regs_fmt_req[DL_FMT_PLAYOUT]),
    .pl_regs_fmt_flow     (dl_regs_fmt_flow[DL_FMT_PLAYOUT]),
    .regs_pl_fmt          (regs_dl_fmt[DL_FMT_PLAYOUT]),
    .pl_regs_table_req    (pl_regs_table_req),
    .pl_regs_table_copy   (pl_regs_table_copy),
    .pl_regs_table_index  (pl_regs_table_index),
    .regs_pl_table_entry  (regs_pl_table_entry),
    .pl_pb_vchk_valid     (pl_pb_vchk_valid),
    .pb_pl_vchk_ready     (pb_pl_vchk_ready),
    .pl_pb_vchk_flow      (pl_pb_vchk_flow),
    .pl_pb_vchk_slot      (pl_pb_vchk_slot),
    .pb_pl_vchk_rsp_valid (pb_pl_vchk_rsp_valid),
    .pb_pl_vchk_rsp_set   (pb_pl_vchk_rsp_set),
    .pl_pb_rd_valid       (pl_pb_rd_valid),
    .pb_pl_rd_ready       (pb_pl_rd_ready),
    .pl_pb_rd_addr        (pl_pb_rd_addr),
    .pb_pl_rd_rsp_valid   (pb_pl_rd_rsp_valid),
    .pb_pl_rd_rsp_data    (pb_pl_rd_rsp_data),
    .pl_play_pos          (pl_play_pos),
    .pl_pb_release_pos    (pl_pb_release_pos),
    .hfh_pcs_tx_valid     (hfh_pcs_tx_valid),
    .hfh_pcs_tx_data      (hfh_pcs_tx_data),
    .hfh_pcs_tx_bf_start  (hfh_pcs_tx_bf_start),
    .hfh_pcs_tx_z         (hfh_pcs_tx_z),
    .hfh_pcs_tx_x         (hfh_pcs_tx_x),
    .tn_tm_cw             (tn_tm_cw),
    .pl_regs_evt          (flow_evt[6])
  );

  // CONTROL-WORD TUNNEL
  if (HFH_CW_TUNNEL) begin : g_cw_tunnel
    hfh_cw_tunnel u_cw_tunnel (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .regs_cw_cfg          (regs_cw_cfg),
      .regs_port_cfg        (regs_port_cfg),
      .regs_ul_stop         (regs_ul_stop),
      .regs_ul_clear        (regs_ul_clear),
      .regs_dl_clear        (regs_dl_clear),
      .fr_tn_cw_valid       (fr_tn_cw_valid),
      .fr_tn_cw             (fr_tn_cw),
      .fr_sch_bf_done_valid (fr_sch_bf_done_valid),
      .fr_sch_bf_done       (fr_sch_bf_done),
      .tn_sch_cw_due        (tn_sch_cw_due),
      .tn_sch_cw_pick       (tn_sch_cw_pick),
      .sch_tn_cw_taken      (sch_tn_cw_taken),
      .dm_tn_rd_valid       (dm_tn_rd_valid),
      .tn_dm_rd_ready       (tn_dm_rd_ready),
      .dm_tn_rd_port        (dm_tn_rd_port),
      .tn_dm_data_valid     (tn_dm_data_valid),
      .dm_tn_data_ready     (dm_tn_data_ready),
      .tn_dm_data           (tn_dm_data),
      .rp_tn_cw_valid       (rp_tn_cw_valid),
      .tn_rp_cw_ready       (tn_rp_cw_ready),
      .rp_tn_cw             (rp_tn_cw),
      .rp_tn_frame_valid    (rp_tn_frame_valid),
      .rp_tn_frame_good     (rp_tn_frame_good),
      .tim_tx_port_time     (tim_tx_port_time),
      .tim_tx_renumber      (tim_tx_renumber),
      .tn_tm_cw             (tn_tm_cw),
      .tn_regs_ul_evt       (global_evt[10:9]),
      .tn_regs_dl_evt       (global_evt[11])
    );
  end else begin : g_no_cw_tunnel
    // Without the tunnel nothing is due, no data comes back and no word is
    // inserted. The parser counts control-word messages as unknown.
    /* verilator lint_off UNUSEDSIGNAL */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
    logic unused_tunnel_inputs;
`pragma diagnostic pop
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_tunnel_inputs = ^{regs_cw_cfg, fr_tn_cw_valid, fr_tn_cw, sch_tn_cw_taken, dm_tn_rd_valid,
                                    dm_tn_rd_port, dm_tn_data_ready, rp_tn_cw_valid, rp_tn_cw,
                                    rp_tn_frame_valid, rp_tn_frame_good};
    assign tn_sch_cw_due    = '0;
    assign tn_sch_cw_pick   = '0;
    assign tn_dm_rd_ready   = 1'b0;
    assign tn_dm_data_valid = 1'b0;
    assign tn_dm_data       = '0;
    assign tn_rp_cw_ready   = 1'b1;
    assign tn_tm_cw         = '0;
    assign global_evt[10:9] = '0;
    assign global_evt[11]   = '0;
  end

  // UNUSED EVENT SOURCES
  assign flow_evt[7] = '0;

endmodule
