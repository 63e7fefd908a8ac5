// Control-word tunnel, uplink staging and downlink insertion.
module hfh_cw_tunnel
  import hfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input hfh_cw_cfg_t   [NUM_PORTS-1:0] regs_cw_cfg,
    input hfh_port_cfg_t [NUM_PORTS-1:0] regs_port_cfg,
    input logic                          regs_ul_stop,
    input logic                          regs_ul_clear,
    input logic                          regs_dl_clear,

    // RECEIVE FRAMERS
    input logic            [NUM_PORTS-1:0] fr_tn_cw_valid,
    input hfh_cw_word_t    [NUM_PORTS-1:0] fr_tn_cw,
    input logic            [NUM_PORTS-1:0] fr_sch_bf_done_valid,
    input hfh_ul_bf_done_t [NUM_PORTS-1:0] fr_sch_bf_done,

    // SCHEDULER
    output logic         [NUM_PORTS-1:0] tn_sch_cw_due,
    output hfh_ul_pick_t [NUM_PORTS-1:0] tn_sch_cw_pick,
    input  logic         [NUM_PORTS-1:0] sch_tn_cw_taken,

    // DEMAPPER
    input  logic                       dm_tn_rd_valid,
    output logic                       tn_dm_rd_ready,
    input  logic          [PORT_W-1:0] dm_tn_rd_port,
    output logic                       tn_dm_data_valid,
    input  logic                       dm_tn_data_ready,
    output hfh_msg_beat_t              tn_dm_data,

    // RECEIVE PARSER
    input  logic            rp_tn_cw_valid,
    output logic            tn_rp_cw_ready,
    input  hfh_cw_rx_beat_t rp_tn_cw,
    input  logic            rp_tn_frame_valid,
    input  logic            rp_tn_frame_good,

    // TRANSMIT
    input  hfh_port_time_t [NUM_PORTS-1:0] tim_tx_port_time,
    input  logic           [NUM_PORTS-1:0] tim_tx_renumber,
    output hfh_cw_tx_t     [NUM_PORTS-1:0] tn_tm_cw,

    // EVENTS
    output hfh_global_evt_t [1:0] tn_regs_ul_evt,
    output hfh_global_evt_t       tn_regs_dl_evt
);

  // UPLINK
  hfh_cw_tunnel_ul u_ul (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_cw_cfg         (regs_cw_cfg),
      .regs_port_cfg       (regs_port_cfg),
      .regs_ul_stop        (regs_ul_stop),
      .regs_ul_clear       (regs_ul_clear),
      .fr_tn_cw_valid      (fr_tn_cw_valid),
      .fr_tn_cw            (fr_tn_cw),
      .fr_sch_bf_done_valid(fr_sch_bf_done_valid),
      .fr_sch_bf_done      (fr_sch_bf_done),
      .tn_sch_cw_due       (tn_sch_cw_due),
      .tn_sch_cw_pick      (tn_sch_cw_pick),
      .sch_tn_cw_taken     (sch_tn_cw_taken),
      .dm_tn_rd_valid      (dm_tn_rd_valid),
      .tn_dm_rd_ready      (tn_dm_rd_ready),
      .dm_tn_rd_port       (dm_tn_rd_port),
      .tn_dm_data_valid    (tn_dm_data_valid),
      .dm_tn_data_ready    (dm_tn_data_ready),
      .tn_dm_data          (tn_dm_data),
      .tn_regs_ul_evt      (tn_regs_ul_evt)
  );

  // DOWNLINK
  hfh_cw_tunnel_dl u_dl (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_cw_cfg      (regs_cw_cfg),
      .regs_port_cfg    (regs_port_cfg),
      .regs_dl_clear    (regs_dl_clear),
      .tim_tx_port_time (tim_tx_port_time),
      .tim_tx_renumber  (tim_tx_renumber),
      .rp_tn_cw_valid   (rp_tn_cw_valid),
      .tn_rp_cw_ready   (tn_rp_cw_ready),
      .rp_tn_cw         (rp_tn_cw),
      .rp_tn_frame_valid(rp_tn_frame_valid),
      .rp_tn_frame_good (rp_tn_frame_good),
      .tn_tm_cw         (tn_tm_cw),
      .tn_regs_dl_evt   (tn_regs_dl_evt)
  );

endmodule
