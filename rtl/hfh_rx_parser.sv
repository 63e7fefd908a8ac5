// Downlink receive parser, from the MAC receive stream to ring writes and commits.
module hfh_rx_parser
  import hfh_pkg::*;
  import hfh_rx_parser_pkg::*;
#(
    parameter bit CW_TUNNEL = 1'b0
) (
    input logic                             clk,
    input logic                             rst_n,
    input hfh_eth_cfg_t                     regs_eth_cfg,
    input hfh_dl_flow_ctl_t [NUM_FLOWS-1:0] regs_dl_flow_ctl,
    input logic                             regs_dl_clear,
    input logic                             pb_busy,

    output logic                          rp_regs_check_fmt_req,
    output logic             [FLOW_W-1:0] rp_regs_check_fmt_flow,
    input  hfh_dl_flow_fmt_t              regs_rp_check_fmt,
    output logic                          rp_regs_commit_fmt_req,
    output logic             [FLOW_W-1:0] rp_regs_commit_fmt_flow,
    input  hfh_dl_flow_fmt_t              regs_rp_commit_fmt,

    input  logic                   mac_hfh_rx_tvalid,
    output logic                   hfh_mac_rx_tready,
    input  logic [     AXIS_W-1:0] mac_hfh_rx_tdata,
    input  logic [AXIS_KEEP_W-1:0] mac_hfh_rx_tkeep,
    input  logic                   mac_hfh_rx_tlast,
    input  logic                   mac_hfh_rx_tuser,

    input hfh_port_time_t [NUM_PORTS-1:0] tim_tx_port_time,
    input hfh_bf_pos_t    [NUM_PORTS-1:0] pl_rp_play_pos,
    input hfh_bf_pos_t    [NUM_PORTS-1:0] pb_rp_swept_pos,
    input logic           [NUM_PORTS-1:0] pb_rp_port_restart,
    input logic           [NUM_FLOWS-1:0] pb_rp_flow_busy,

    output logic         rp_pb_wr_valid,
    input  logic         pb_rp_wr_ready,
    output hfh_ring_wr_t rp_pb_wr,
    input  logic         pb_rp_wr_done,
    input  logic         pb_rp_wr_nopage,

    output logic                  rp_pb_vq_valid,
    input  logic                  pb_rp_vq_ready,
    output logic [    FLOW_W-1:0] rp_pb_vq_flow,
    output logic [MSG_SLOT_W-1:0] rp_pb_vq_slot,
    input  logic                  pb_rp_vq_rsp_valid,
    input  logic                  pb_rp_vq_rsp_set,

    output logic               rp_pb_commit_valid,
    input  logic               pb_rp_commit_ready,
    output hfh_commit_t        rp_pb_commit,
    input  logic               pb_rp_commit_rsp_valid,
    input  hfh_commit_result_e pb_rp_commit_rsp_result,

    input  logic            [1:0] regs_rp_evt_ready,
    output hfh_flow_evt_t   [1:0] rp_regs_flow_evt,
    output hfh_global_evt_t [1:0] rp_regs_global_evt,

    output logic            rp_tn_cw_valid,
    input  logic            tn_rp_cw_ready,
    output hfh_cw_rx_beat_t rp_tn_cw,
    output logic            rp_tn_frame_valid,
    output logic            rp_tn_frame_good
);

  // INGRESS FIFO
  logic            ig_fc_valid;
  logic            fc_ig_ready;
  hfh_rp_in_beat_t ig_fc_beat;

  hfh_rx_parser_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_dl_clear    (regs_dl_clear),
      .pb_busy          (pb_busy),
      .mac_hfh_rx_tvalid(mac_hfh_rx_tvalid),
      .hfh_mac_rx_tready(hfh_mac_rx_tready),
      .mac_hfh_rx_tdata (mac_hfh_rx_tdata),
      .mac_hfh_rx_tkeep (mac_hfh_rx_tkeep),
      .mac_hfh_rx_tlast (mac_hfh_rx_tlast),
      .mac_hfh_rx_tuser (mac_hfh_rx_tuser),
      .ig_fc_valid      (ig_fc_valid),
      .fc_ig_ready      (fc_ig_ready),
      .ig_fc_beat       (ig_fc_beat)
  );

  // FRAME CHECKS
  logic                fc_wk_valid;
  logic                wk_fc_ready;
  hfh_rp_beat_t        fc_wk_beat;
  hfh_rp_frame_flags_t fc_wk_flags;

  hfh_rx_parser_frame u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dl_clear(regs_dl_clear),
      .regs_eth_cfg (regs_eth_cfg),
      .ig_fc_valid  (ig_fc_valid),
      .fc_ig_ready  (fc_ig_ready),
      .ig_fc_beat   (ig_fc_beat),
      .fc_wk_valid  (fc_wk_valid),
      .wk_fc_ready  (wk_fc_ready),
      .fc_wk_beat   (fc_wk_beat),
      .fc_wk_flags  (fc_wk_flags)
  );

  // CHAIN WALKER
  logic                      wk_wr_beat_valid;
  logic                      wr_wk_beat_ready;
  logic         [AXIS_W-1:0] wk_wr_beat_data;
  logic                      wk_wr_beat_last;
  logic                      wk_ck_valid;
  logic                      ck_wk_ready;
  hfh_rp_desc_t              wk_ck_desc;

  hfh_rx_parser_walker u_walker (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_dl_clear   (regs_dl_clear),
      .fc_wk_valid     (fc_wk_valid),
      .wk_fc_ready     (wk_fc_ready),
      .fc_wk_beat      (fc_wk_beat),
      .fc_wk_flags     (fc_wk_flags),
      .wk_wr_beat_valid(wk_wr_beat_valid),
      .wr_wk_beat_ready(wr_wk_beat_ready),
      .wk_wr_beat_data (wk_wr_beat_data),
      .wk_wr_beat_last (wk_wr_beat_last),
      .wk_ck_valid     (wk_ck_valid),
      .ck_wk_ready     (ck_wk_ready),
      .wk_ck_desc      (wk_ck_desc)
  );

  // MESSAGE CHECKS
  logic                         ck_wr_valid;
  logic                         wr_ck_ready;
  hfh_rp_msg_t                  ck_wr_msg;
  logic                         cm_ck_frame_done;
  logic                         cm_ck_clear_valid;
  hfh_rp_tag_t                  cm_ck_clear_index;
  logic        [  LIST_IDX_W:0] cm_ck_release;
  logic        [LIST_DEPTH-1:0] ck_cm_discard;
  logic                         ck_cm_disable_valid;
  logic        [    FLOW_W-1:0] ck_cm_disable_flow;
  logic        [  LIST_IDX_W:0] ck_cm_entry_next;

  hfh_rx_parser_check #(
      .CW_TUNNEL(CW_TUNNEL)
  ) u_check (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_dl_clear         (regs_dl_clear),
      .regs_eth_cfg          (regs_eth_cfg),
      .regs_dl_flow_ctl      (regs_dl_flow_ctl),
      .tim_tx_port_time      (tim_tx_port_time),
      .pl_rp_play_pos        (pl_rp_play_pos),
      .pb_rp_swept_pos       (pb_rp_swept_pos),
      .pb_rp_port_restart    (pb_rp_port_restart),
      .pb_rp_flow_busy       (pb_rp_flow_busy),
      .rp_regs_check_fmt_req (rp_regs_check_fmt_req),
      .rp_regs_check_fmt_flow(rp_regs_check_fmt_flow),
      .regs_rp_check_fmt     (regs_rp_check_fmt),
      .wk_ck_valid           (wk_ck_valid),
      .ck_wk_ready           (ck_wk_ready),
      .wk_ck_desc            (wk_ck_desc),
      .cm_ck_frame_done      (cm_ck_frame_done),
      .cm_ck_clear_valid     (cm_ck_clear_valid),
      .cm_ck_clear_index     (cm_ck_clear_index),
      .cm_ck_release         (cm_ck_release),
      .ck_cm_discard         (ck_cm_discard),
      .ck_cm_disable_valid   (ck_cm_disable_valid),
      .ck_cm_disable_flow    (ck_cm_disable_flow),
      .ck_cm_entry_next      (ck_cm_entry_next),
      .rp_pb_vq_valid        (rp_pb_vq_valid),
      .pb_rp_vq_ready        (pb_rp_vq_ready),
      .rp_pb_vq_flow         (rp_pb_vq_flow),
      .rp_pb_vq_slot         (rp_pb_vq_slot),
      .pb_rp_vq_rsp_valid    (pb_rp_vq_rsp_valid),
      .pb_rp_vq_rsp_set      (pb_rp_vq_rsp_set),
      .ck_wr_valid           (ck_wr_valid),
      .wr_ck_ready           (wr_ck_ready),
      .ck_wr_msg             (ck_wr_msg)
  );

  // RING WRITER
  logic              wr_cm_list_valid;
  hfh_rp_tag_t       wr_cm_list_index;
  hfh_rp_entry_t     wr_cm_list_entry;
  logic              wr_cm_tag_valid;
  hfh_rp_tag_t       wr_cm_tag_index;
  logic              cm_wr_tag_full;
  logic              wr_cm_end_valid;
  logic              cm_wr_end_ready;
  hfh_rp_frame_end_t wr_cm_end;

  hfh_rx_parser_writer #(
      .CW_TUNNEL(CW_TUNNEL)
  ) u_writer (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_dl_clear    (regs_dl_clear),
      .wk_wr_beat_valid (wk_wr_beat_valid),
      .wr_wk_beat_ready (wr_wk_beat_ready),
      .wk_wr_beat_data  (wk_wr_beat_data),
      .wk_wr_beat_last  (wk_wr_beat_last),
      .ck_wr_valid      (ck_wr_valid),
      .wr_ck_ready      (wr_ck_ready),
      .ck_wr_msg        (ck_wr_msg),
      .rp_pb_wr_valid   (rp_pb_wr_valid),
      .pb_rp_wr_ready   (pb_rp_wr_ready),
      .rp_pb_wr         (rp_pb_wr),
      .wr_cm_list_valid (wr_cm_list_valid),
      .wr_cm_list_index (wr_cm_list_index),
      .wr_cm_list_entry (wr_cm_list_entry),
      .wr_cm_tag_valid  (wr_cm_tag_valid),
      .wr_cm_tag_index  (wr_cm_tag_index),
      .cm_wr_tag_full   (cm_wr_tag_full),
      .wr_cm_end_valid  (wr_cm_end_valid),
      .cm_wr_end_ready  (cm_wr_end_ready),
      .wr_cm_end        (wr_cm_end),
      .rp_tn_cw_valid   (rp_tn_cw_valid),
      .tn_rp_cw_ready   (tn_rp_cw_ready),
      .rp_tn_cw         (rp_tn_cw),
      .rp_tn_frame_valid(rp_tn_frame_valid),
      .rp_tn_frame_good (rp_tn_frame_good)
  );

  // COMMIT LIST
  hfh_rx_parser_commit u_commit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_dl_clear          (regs_dl_clear),
      .regs_dl_flow_ctl       (regs_dl_flow_ctl),
      .rp_regs_commit_fmt_req (rp_regs_commit_fmt_req),
      .rp_regs_commit_fmt_flow(rp_regs_commit_fmt_flow),
      .regs_rp_commit_fmt     (regs_rp_commit_fmt),
      .wr_cm_list_valid       (wr_cm_list_valid),
      .wr_cm_list_index       (wr_cm_list_index),
      .wr_cm_list_entry       (wr_cm_list_entry),
      .wr_cm_tag_valid        (wr_cm_tag_valid),
      .wr_cm_tag_index        (wr_cm_tag_index),
      .cm_wr_tag_full         (cm_wr_tag_full),
      .wr_cm_end_valid        (wr_cm_end_valid),
      .cm_wr_end_ready        (cm_wr_end_ready),
      .wr_cm_end              (wr_cm_end),
      .pb_rp_wr_done          (pb_rp_wr_done),
      .pb_rp_wr_nopage        (pb_rp_wr_nopage),
      .cm_ck_frame_done       (cm_ck_frame_done),
      .cm_ck_clear_valid      (cm_ck_clear_valid),
      .cm_ck_clear_index      (cm_ck_clear_index),
      .cm_ck_release          (cm_ck_release),
      .ck_cm_discard          (ck_cm_discard),
      .ck_cm_disable_valid    (ck_cm_disable_valid),
      .ck_cm_disable_flow     (ck_cm_disable_flow),
      .ck_cm_entry_next       (ck_cm_entry_next),
      .pb_rp_port_restart     (pb_rp_port_restart),
      .rp_pb_commit_valid     (rp_pb_commit_valid),
      .pb_rp_commit_ready     (pb_rp_commit_ready),
      .rp_pb_commit           (rp_pb_commit),
      .pb_rp_commit_rsp_valid (pb_rp_commit_rsp_valid),
      .pb_rp_commit_rsp_result(pb_rp_commit_rsp_result),
      .regs_rp_evt_ready      (regs_rp_evt_ready),
      .rp_regs_flow_evt       (rp_regs_flow_evt),
      .rp_regs_global_evt     (rp_regs_global_evt)
  );

endmodule
