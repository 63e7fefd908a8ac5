// Checks of the control-word tunnel's downlink half, bound into every instance.
module hfh_cw_tunnel_dl_assert
  import hfh_pkg::*;
#(
    parameter int unsigned STORE_ADDR_W = PORT_W + 7,
    parameter int unsigned OFFSET_W     = 10,
    parameter int unsigned LIST_CNT_W   = 7,
    parameter int unsigned LOST_CNT_W   = 3
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input hfh_cw_cfg_t     [   NUM_PORTS-1:0]                  regs_cw_cfg,
    input logic                                                regs_dl_clear,
    input logic                                                rp_tn_cw_valid,
    input logic                                                tn_rp_cw_ready,
    input hfh_cw_rx_beat_t                                     rp_tn_cw,
    input logic                                                rp_tn_frame_valid,
    input logic                                                frame_pending_q,
    input logic                                                data_state,
    input logic                                                read_issue,
    input hfh_cw_tx_t      [   NUM_PORTS-1:0]                  tn_tm_cw,
    input logic            [   NUM_PORTS-1:0][CW_XS_COUNT-1:0] committed_q,
    input logic            [   NUM_PORTS-1:0]                  playing_q,
    input logic            [   NUM_PORTS-1:0]                  read_pending_q,
    input hfh_cw_tx_t      [   NUM_PORTS-1:0]                  word_q,
    input logic            [   NUM_PORTS-1:0][   OFFSET_W-1:0] play_offset_q,
    input logic                                                write_emit,
    input logic            [STORE_ADDR_W-1:0]                  write_addr,
    input logic                                                decide,
    input logic            [  LIST_CNT_W-1:0]                  list_count_q,
    input logic            [   NUM_PORTS-1:0][ LOST_CNT_W-1:0] lost_count_q
);

  // RECEIVE HANDSHAKE
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dl_clear |-> !tn_rp_cw_ready)
  else $error("control-word beat taken during a downlink reset");

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tn_rp_cw_ready |-> rp_tn_cw_valid);

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    rp_tn_cw_valid && !tn_rp_cw_ready |=> rp_tn_cw_valid && $stable(
      rp_tn_cw
  ))
  else $error("control-word beat changed before it was taken");

  a_one_frame_open :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    rp_tn_frame_valid |-> !frame_pending_q)
  else $error("frame end while the previous one is still pending");

  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> (list_count_q < LIST_CNT_W'(MAX_MSGS_PER_FRAME)))
  else $error("more than 64 control-word messages in one frame");

  a_data_at_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_state && rp_tn_cw_valid && !read_issue && !regs_dl_clear |-> tn_rp_cw_ready)
  else $error("message beat not taken in a cycle without a word read");

  // WORD STORE
  logic [PORT_W-1:0] write_port;
  logic [       1:0] write_xs;
  logic [       4:0] write_row;

  assign write_port = write_addr[STORE_ADDR_W-1:7];
  assign write_xs   = write_addr[6:5];
  assign write_row  = write_addr[4:0];

  a_committed_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) write_emit |-> !committed_q[write_port][write_xs])
  else $error("write into a committed control-word slot");

  // A word still to be played in the quarter under way is never overwritten. Its
  // bytes start at the port's play offset, and none remains after the last selected Ns.
  logic [OFFSET_W:0] write_row_end;
  logic              words_left;

  assign write_row_end = (OFFSET_W + 1)'({write_row, 5'd0}) + (OFFSET_W + 1)'(32);
  assign words_left = |(regs_cw_cfg[write_port].ns_select >> word_q[write_port].x[5:0] >> 1);

  a_playing_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_emit && playing_q[write_port] && (word_q[write_port].x[7:6] == write_xs)
    |-> !read_pending_q[write_port]
        && (!words_left || (write_row_end <= (OFFSET_W + 1)'(play_offset_q[write_port]))))
  else $error("write into the control-word slot being played");

  // WORDS TO THE MAPPERS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [5:0] ns;
    logic [1:0] xs;

    assign ns = tn_tm_cw[port].x[5:0];
    assign xs = tn_tm_cw[port].x[7:6];

    a_valid_tunneled :
    assert property (@(posedge clk) disable iff (!rst_n)
      tn_tm_cw[port].valid |-> regs_cw_cfg[port].active && (ns != '0)
                               && regs_cw_cfg[port].ns_select[ns] && regs_cw_cfg[port].xs_select[xs])
    else $error("control word offered for an X that is not tunneled");

    // Four discarded slots, an empty quarter waiting and one more begun while they drain
    a_lost_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) lost_count_q[port] <= LOST_CNT_W'(6))
    else $error("port %0d holds %0d LOST events", port, lost_count_q[port]);

    a_zero_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n) regs_dl_clear && $past(
        regs_dl_clear
    ) |-> (tn_tm_cw[port].word == '0))
    else $error("tunneled word during a downlink reset");
  end

endmodule

bind hfh_cw_tunnel_dl hfh_cw_tunnel_dl_assert #(
    .STORE_ADDR_W(STORE_ADDR_W),
    .OFFSET_W    (OFFSET_W),
    .LIST_CNT_W  (LIST_CNT_W),
    .LOST_CNT_W  (LOST_CNT_W)
) u_assert (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_cw_cfg      (regs_cw_cfg),
    .regs_dl_clear    (regs_dl_clear),
    .rp_tn_cw_valid   (rp_tn_cw_valid),
    .tn_rp_cw_ready   (tn_rp_cw_ready),
    .rp_tn_cw         (rp_tn_cw),
    .rp_tn_frame_valid(rp_tn_frame_valid),
    .frame_pending_q  (frame_pending_q),
    .data_state       (state_q == RX_DATA),
    .read_issue       (read_issue),
    .tn_tm_cw         (tn_tm_cw),
    .committed_q      (committed_q),
    .playing_q        (playing_q),
    .read_pending_q   (read_pending_q),
    .word_q           (word_q),
    .play_offset_q    (play_offset_q),
    .write_emit       (write_emit),
    .write_addr       (write_addr),
    .decide           (decide),
    .list_count_q     (list_count_q),
    .lost_count_q     (lost_count_q)
);
