// Protocol and ordering checks of the downlink receive parser.
module hfh_rx_parser_assert
  import hfh_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             regs_dl_clear,
    input logic                             pb_busy,
    input logic                             mac_hfh_rx_tvalid,
    input logic                             hfh_mac_rx_tready,
    input logic                             rp_pb_wr_valid,
    input logic                             pb_rp_wr_ready,
    input hfh_ring_wr_t                     rp_pb_wr,
    input logic                             pb_rp_wr_done,
    input logic                             rp_pb_vq_valid,
    input logic                             pb_rp_vq_ready,
    input logic            [    FLOW_W-1:0] rp_pb_vq_flow,
    input logic            [MSG_SLOT_W-1:0] rp_pb_vq_slot,
    input logic                             pb_rp_vq_rsp_valid,
    input logic                             rp_pb_commit_valid,
    input logic                             pb_rp_commit_ready,
    input hfh_commit_t                      rp_pb_commit,
    input logic                             pb_rp_commit_rsp_valid,
    input logic            [           1:0] regs_rp_evt_ready,
    input hfh_flow_evt_t   [           1:0] rp_regs_flow_evt,
    input hfh_global_evt_t [           1:0] rp_regs_global_evt,
    input logic                             rp_tn_cw_valid,
    input logic                             tn_rp_cw_ready,
    input hfh_cw_rx_beat_t                  rp_tn_cw,
    input logic                             rp_tn_frame_valid
);

  localparam int unsigned COUNT_W = 16;

  // OUTSTANDING REQUESTS
  logic [COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] queries_open;
  logic [COUNT_W-1:0] commits_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open  <= '0;
      queries_open <= '0;
      commits_open <= '0;
    end else if (regs_dl_clear) begin
      writes_open  <= '0;
      queries_open <= '0;
      commits_open <= '0;
    end else begin
      writes_open  <= writes_open + COUNT_W'(rp_pb_wr_valid && pb_rp_wr_ready)
                      - COUNT_W'(pb_rp_wr_done);
      queries_open <= queries_open + COUNT_W'(rp_pb_vq_valid && pb_rp_vq_ready)
                      - COUNT_W'(pb_rp_vq_rsp_valid);
      commits_open <= commits_open + COUNT_W'(rp_pb_commit_valid && pb_rp_commit_ready)
                      - COUNT_W'(pb_rp_commit_rsp_valid);
    end
  end

  // INGRESS
  a_tready_held_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    (regs_dl_clear || pb_busy) |-> !hfh_mac_rx_tready);

  // REQUESTS HELD UNTIL TAKEN
  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_pb_wr_valid && !pb_rp_wr_ready) |=> (rp_pb_wr_valid && $stable(
      rp_pb_wr
  )));

  a_query_stable :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_pb_vq_valid && !pb_rp_vq_ready)
    |=> (rp_pb_vq_valid && $stable(
      rp_pb_vq_flow
  ) && $stable(
      rp_pb_vq_slot
  )));

  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_pb_commit_valid && !pb_rp_commit_ready)
    |=> (rp_pb_commit_valid && $stable(
      rp_pb_commit
  )));

  a_write_has_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_pb_wr_valid |-> (rp_pb_wr.byte_enable != '0));

  // ANSWERS MATCH REQUESTS
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    pb_rp_wr_done |-> (writes_open != '0));

  a_query_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    pb_rp_vq_rsp_valid |-> (queries_open != '0));

  a_commit_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    pb_rp_commit_rsp_valid |-> (commits_open != '0));

  // EVENTS
  for (genvar i = 0; i < 2; i++) begin : g_events
    a_flow_event_id :
    assert property (@(posedge clk) disable iff (!rst_n)
      rp_regs_flow_evt[i].valid
      |-> (rp_regs_flow_evt[i].id inside {CNT_DL_ACCEPTED, CNT_DL_LATE, CNT_DL_EARLY,
                                          CNT_DL_DUPLICATE, CNT_DL_SEQUENCE, CNT_DL_FORMAT}));

    a_global_event_id :
    assert property (@(posedge clk) disable iff (!rst_n)
      rp_regs_global_evt[i].valid
      |-> (rp_regs_global_evt[i].id inside {GCNT_RX_BAD_FRAME, GCNT_RX_FILTERED,
                                            GCNT_RX_OVERSIZE, GCNT_RX_RUNT,
                                            GCNT_RX_CHAIN_OVERRUN, GCNT_RX_EXCESS_MSG,
                                            GCNT_RX_UNKNOWN, GCNT_RX_REVISION,
                                            GCNT_POOL_EXHAUSTED}));
  end

  // COUNTER QUEUE ROOM
  a_check_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) rp_regs_flow_evt[0].valid |-> $past(
      regs_rp_evt_ready[0]
  ))
  else $error("message check event raised into a queue without room");

  a_commit_offer_room :
  assert property (@(posedge clk) disable iff (!rst_n) rp_pb_commit_valid && !$past(
      rp_pb_commit_valid && !pb_rp_commit_ready
  ) |-> regs_rp_evt_ready[1])
  else $error("commit offered while its result queue lacks room");

  // TUNNEL STREAM
  logic tunnel_open;  // a control-word message has begun and not ended

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tunnel_open <= 1'b0;
    end else if (regs_dl_clear) begin
      tunnel_open <= 1'b0;
    end else if (rp_tn_cw_valid && tn_rp_cw_ready) begin
      tunnel_open <= !rp_tn_cw.last;
    end
  end

  a_tunnel_stable :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_tn_cw_valid && !tn_rp_cw_ready) |=> (rp_tn_cw_valid && $stable(
      rp_tn_cw
  )));

  a_tunnel_first :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    rp_tn_cw_valid |-> (rp_tn_cw.first == !tunnel_open));

  a_tunnel_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_tn_cw_valid && !rp_tn_cw.last) |-> (rp_tn_cw.nbytes == 6'(AXIS_BYTES) && !rp_tn_cw.dropped));

  a_tunnel_frame_between_messages :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    rp_tn_frame_valid |-> (!tunnel_open && !rp_tn_cw_valid));

  // ACCESS RIGHT AFTER A DOWNLINK RESET
  c_tready_after_clear :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(
      regs_dl_clear
  ) && mac_hfh_rx_tvalid && hfh_mac_rx_tready);

endmodule

bind hfh_rx_parser hfh_rx_parser_assert u_rx_parser_assert (.*);
