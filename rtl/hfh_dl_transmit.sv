// Downlink transmit path: playout, frame buffer and the four CPRI transmit mappers.
module hfh_dl_transmit
  import hfh_pkg::*;
  import hfh_playout_pkg::*;
#(
    parameter bit COMPRESSION = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input hfh_port_cfg_t    [NUM_PORTS-1:0]                regs_port_cfg,
    input hfh_dl_flow_ctl_t [NUM_FLOWS-1:0]                regs_dl_flow_ctl,
    input hfh_table_range_t [          1:0][NUM_PORTS-1:0] regs_dl_range,
    input hfh_table_sel_t   [NUM_PORTS-1:0]                regs_dl_table_sel,
    input logic                                            regs_dl_clear,
    input hfh_port_time_t   [NUM_PORTS-1:0]                tim_tx_port_time,
    input logic             [NUM_PORTS-1:0]                tim_tx_renumber,
    input hfh_cw_tx_t       [NUM_PORTS-1:0]                tn_tm_cw,

    // FORMAT AND TABLE READS
    output logic                               pl_regs_fmt_req,
    output logic             [     FLOW_W-1:0] pl_regs_fmt_flow,
    input  hfh_dl_flow_fmt_t                   regs_pl_fmt,
    output logic                               pl_regs_table_req,
    output logic                               pl_regs_table_copy,
    output logic             [TABLE_IDX_W-1:0] pl_regs_table_index,
    input  hfh_table_entry_t                   regs_pl_table_entry,

    // PAGE BUFFER
    output logic                                       pl_pb_vchk_valid,
    input  logic                                       pb_pl_vchk_ready,
    output logic           [    FLOW_W-1:0]            pl_pb_vchk_flow,
    output logic           [MSG_SLOT_W-1:0]            pl_pb_vchk_slot,
    input  logic                                       pb_pl_vchk_rsp_valid,
    input  logic                                       pb_pl_vchk_rsp_set,
    output logic           [  PL_LANES-1:0]            pl_pb_rd_valid,
    input  logic           [  PL_LANES-1:0]            pb_pl_rd_ready,
    output hfh_ring_addr_t [  PL_LANES-1:0]            pl_pb_rd_addr,
    input  logic           [  PL_LANES-1:0]            pb_pl_rd_rsp_valid,
    input  logic           [  PL_LANES-1:0][ROW_W-1:0] pb_pl_rd_rsp_data,
    output hfh_bf_pos_t    [ NUM_PORTS-1:0]            pl_play_pos,
    output hfh_bf_pos_t    [ NUM_PORTS-1:0]            pl_pb_release_pos,

    // CPRI TRANSMIT
    output logic [NUM_PORTS-1:0]             hfh_pcs_tx_valid,
    output logic [NUM_PORTS-1:0][BEAT_W-1:0] hfh_pcs_tx_data,
    output logic [NUM_PORTS-1:0]             hfh_pcs_tx_bf_start,
    output logic [NUM_PORTS-1:0][   Z_W-1:0] hfh_pcs_tx_z,
    output logic [NUM_PORTS-1:0][   X_W-1:0] hfh_pcs_tx_x,

    output hfh_flow_evt_t pl_regs_evt
);

  // FRAME BUFFER LINKS
  logic [NUM_PORTS-1:0][FB_ROW_IDX_W-1:0]                fb_rows;
  logic [NUM_PORTS-1:0][    FB_SLOTS-1:0][FB_ADDR_W-1:0] fb_slot_base;
  logic [ FB_BANKS-1:0]                                  pl_fb_wr_valid;
  logic [ FB_BANKS-1:0][   FB_ADDR_W-1:0]                pl_fb_wr_addr;
  logic [ FB_BANKS-1:0][       ROW_W-1:0]                pl_fb_wr_data;
  logic [NUM_PORTS-1:0][   FB_SLOT_W-1:0]                pl_tx_next_slot;
  logic [NUM_PORTS-1:0][    FB_SLOTS-1:0]                pl_tx_slot_ready;
  logic [NUM_PORTS-1:0]                                  pl_tx_discard;
  logic [NUM_PORTS-1:0]                                  fb_tx_rd_open;
  logic [NUM_PORTS-1:0]                                  fb_tx_rd_bank;
  logic [NUM_PORTS-1:0]                                  tx_fb_rd_valid;
  logic [NUM_PORTS-1:0][   FB_ADDR_W-1:0]                tx_fb_rd_addr;
  logic [NUM_PORTS-1:0]                                  fb_tx_rd_rsp_valid;
  logic [NUM_PORTS-1:0][       ROW_W-1:0]                fb_tx_rd_rsp_data;

  // PLAYOUT
  hfh_playout #(
      .COMPRESSION(COMPRESSION)
  ) u_playout (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_port_cfg       (regs_port_cfg),
      .regs_dl_flow_ctl    (regs_dl_flow_ctl),
      .regs_dl_range       (regs_dl_range),
      .regs_dl_table_sel   (regs_dl_table_sel),
      .regs_dl_clear       (regs_dl_clear),
      .tim_tx_port_time    (tim_tx_port_time),
      .tim_tx_renumber     (tim_tx_renumber),
      .pl_regs_fmt_req     (pl_regs_fmt_req),
      .pl_regs_fmt_flow    (pl_regs_fmt_flow),
      .regs_pl_fmt         (regs_pl_fmt),
      .pl_regs_table_req   (pl_regs_table_req),
      .pl_regs_table_copy  (pl_regs_table_copy),
      .pl_regs_table_index (pl_regs_table_index),
      .regs_pl_table_entry (regs_pl_table_entry),
      .pl_pb_vchk_valid    (pl_pb_vchk_valid),
      .pb_pl_vchk_ready    (pb_pl_vchk_ready),
      .pl_pb_vchk_flow     (pl_pb_vchk_flow),
      .pl_pb_vchk_slot     (pl_pb_vchk_slot),
      .pb_pl_vchk_rsp_valid(pb_pl_vchk_rsp_valid),
      .pb_pl_vchk_rsp_set  (pb_pl_vchk_rsp_set),
      .pl_pb_rd_valid      (pl_pb_rd_valid),
      .pb_pl_rd_ready      (pb_pl_rd_ready),
      .pl_pb_rd_addr       (pl_pb_rd_addr),
      .pb_pl_rd_rsp_valid  (pb_pl_rd_rsp_valid),
      .pb_pl_rd_rsp_data   (pb_pl_rd_rsp_data),
      .pl_play_pos         (pl_play_pos),
      .pl_pb_release_pos   (pl_pb_release_pos),
      .fb_rows             (fb_rows),
      .fb_slot_base        (fb_slot_base),
      .pl_fb_wr_valid      (pl_fb_wr_valid),
      .pl_fb_wr_addr       (pl_fb_wr_addr),
      .pl_fb_wr_data       (pl_fb_wr_data),
      .pl_tx_next_slot     (pl_tx_next_slot),
      .pl_tx_slot_ready    (pl_tx_slot_ready),
      .pl_tx_discard       (pl_tx_discard),
      .pl_regs_evt         (pl_regs_evt)
  );

  // FRAME BUFFER
  hfh_dl_frame_buffer u_frame_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_port_cfg     (regs_port_cfg),
      .tim_tx_port_time  (tim_tx_port_time),
      .pl_tx_next_slot   (pl_tx_next_slot),
      .fb_rows           (fb_rows),
      .fb_slot_base      (fb_slot_base),
      .pl_fb_wr_valid    (pl_fb_wr_valid),
      .pl_fb_wr_addr     (pl_fb_wr_addr),
      .pl_fb_wr_data     (pl_fb_wr_data),
      .fb_tx_rd_open     (fb_tx_rd_open),
      .fb_tx_rd_bank     (fb_tx_rd_bank),
      .tx_fb_rd_valid    (tx_fb_rd_valid),
      .tx_fb_rd_addr     (tx_fb_rd_addr),
      .fb_tx_rd_rsp_valid(fb_tx_rd_rsp_valid),
      .fb_tx_rd_rsp_data (fb_tx_rd_rsp_data)
  );

  // TRANSMIT MAPPERS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_mapper
    hfh_cpri_tx_mapper u_mapper (
        .clk                (clk),
        .rst_n              (rst_n),
        .regs_port_cfg      (regs_port_cfg[port]),
        .regs_dl_clear      (regs_dl_clear),
        .tim_tx_port_time   (tim_tx_port_time[port]),
        .tn_tm_cw           (tn_tm_cw[port]),
        .pl_tx_next_slot    (pl_tx_next_slot[port]),
        .pl_tx_slot_ready   (pl_tx_slot_ready[port]),
        .pl_tx_discard      (pl_tx_discard[port]),
        .fb_rows            (fb_rows[port]),
        .fb_slot_base       (fb_slot_base[port]),
        .fb_tx_rd_open      (fb_tx_rd_open[port]),
        .fb_tx_rd_bank      (fb_tx_rd_bank[port]),
        .tx_fb_rd_valid     (tx_fb_rd_valid[port]),
        .tx_fb_rd_addr      (tx_fb_rd_addr[port]),
        .fb_tx_rd_rsp_valid (fb_tx_rd_rsp_valid[port]),
        .fb_tx_rd_rsp_data  (fb_tx_rd_rsp_data[port]),
        .hfh_pcs_tx_valid   (hfh_pcs_tx_valid[port]),
        .hfh_pcs_tx_data    (hfh_pcs_tx_data[port]),
        .hfh_pcs_tx_bf_start(hfh_pcs_tx_bf_start[port]),
        .hfh_pcs_tx_z       (hfh_pcs_tx_z[port]),
        .hfh_pcs_tx_x       (hfh_pcs_tx_x[port])
    );
  end

endmodule
