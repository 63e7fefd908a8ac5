// Checks of the CPRI receive framer, bound into every instance.
module hfh_cpri_rx_framer_assert
  import hfh_pkg::*;
#(
    parameter int unsigned ROW_FIFO_DEPTH = 4,
    parameter int unsigned DONE_FIFO_DEPTH = 4,
    localparam int unsigned ROW_PTR_W = $clog2(ROW_FIFO_DEPTH),
    localparam int unsigned DONE_PTR_W = $clog2(DONE_FIFO_DEPTH)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              port_active,
    input logic                              fr_pb_wr_valid,
    input logic                              pb_fr_wr_ready,
    input hfh_pool_wr_t                      fr_pb_wr,
    input logic                              pb_fr_wr_done,
    input logic            [    ROW_PTR_W:0] row_count_q,
    input logic            [            1:0] push_wanted,
    input logic                              push_fits,
    input logic            [            7:0] push_total_q,
    input logic            [            7:0] done_total_q,
    input logic            [   DONE_PTR_W:0] done_count_q,
    input logic                              done_push,
    input logic                              done_pop,
    input logic                              beat_start,
    input logic                              beat_cont,
    input logic                              beat_close,
    input logic                              short_close,
    input logic                              timeout_close,
    input logic                              fr_sch_bf_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the slot and good flag are checked
    input hfh_ul_bf_done_t                   fr_sch_bf_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [UL_RING_MAX-1:0] fr_sch_ring_good,
    input logic            [  UL_RING_W-1:0] cfg_ring_bfs_q,
    input logic                              cfg_enable_q,
    input logic                              in_valid_q,
    input logic                              in_start_q,
    input logic            [        Z_W-1:0] in_z_q,
    input logic                              bfn_load,
    input logic            [      RFN_W-1:0] rfn_q,
    input logic                              fr_regs_rf_start
);

  // ROW FIFO
  a_row_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_wanted != '0 |-> push_fits)
  else $error("row FIFO full, the page buffer stalled the framer too long");

  a_row_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_count_q <= (ROW_PTR_W + 1)'(ROW_FIFO_DEPTH));

  // POOL WRITE HANDSHAKE
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fr_pb_wr_valid && !pb_fr_wr_ready |=> fr_pb_wr_valid && $stable(
      fr_pb_wr
  ))
  else $error("row write withdrawn or changed before it was accepted");

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pb_fr_wr_done |-> (push_total_q - done_total_q) != '0)
  else $error("write completion without an outstanding write");

  // BF DONE QUEUE
  a_done_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_push && !done_pop |-> done_count_q < (DONE_PTR_W + 1)'(DONE_FIFO_DEPTH))
  else $error("BF done queue overflow");

  a_one_close :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {beat_close && !short_close, short_close, timeout_close}
  ));

  // The done queue output numbers BFs in start order, so a BF must never start and close in the
  // cycle that cuts the previous one short
  a_close_per_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_close && short_close))
  else $error("two BFs closed in one cycle");

  a_beat_needs_bf :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_start && beat_cont));

  // RING VALID BITS
  a_done_slot_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    fr_sch_bf_done_valid |-> fr_sch_bf_done.ring_idx < cfg_ring_bfs_q);

  a_good_marks_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !port_active)
    fr_sch_bf_done_valid && fr_sch_bf_done.good |-> fr_sch_ring_good[fr_sch_bf_done.ring_idx])
  else $error("good BF reported without its ring slot marked");

  // RADIO FRAME NUMBER
  // Own record of the last BF start
  logic             rfn_start;
  logic             rfn_lower_z;
  logic             rfn_have_z_q;
  logic [  Z_W-1:0] rfn_last_z_q;
  logic             rfn_step_due_q;
  logic [RFN_W-1:0] rfn_plus_one_q;
  logic             rfn_frame_start_q;

  assign rfn_start   = cfg_enable_q && in_valid_q && in_start_q;
  assign rfn_lower_z = rfn_have_z_q && (in_z_q < rfn_last_z_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfn_have_z_q <= 1'b0;
      rfn_last_z_q <= '0;
    end else if (!cfg_enable_q) begin
      rfn_have_z_q <= 1'b0;
    end else if (rfn_start) begin
      rfn_have_z_q <= 1'b1;
      rfn_last_z_q <= in_z_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfn_step_due_q    <= 1'b0;
      rfn_plus_one_q    <= '0;
      rfn_frame_start_q <= 1'b0;
    end else begin
      rfn_step_due_q    <= rfn_start && rfn_lower_z && !bfn_load;
      rfn_plus_one_q    <= rfn_q + RFN_W'('d1);
      rfn_frame_start_q <= rfn_start && rfn_lower_z;
    end
  end

  a_rfn_step_at_lower_z :
  assert property (@(posedge clk) disable iff (!rst_n) rfn_step_due_q |-> rfn_q == rfn_plus_one_q)
  else $error("BF start with a lower Z did not add one to the radio frame number");

  a_rf_start_at_lower_z :
  assert property (@(posedge clk) disable iff (!rst_n) fr_regs_rf_start == rfn_frame_start_q)
  else $error("radio frame start pulse not at a BF start with a lower Z");

endmodule

bind hfh_cpri_rx_framer hfh_cpri_rx_framer_assert #(
    .ROW_FIFO_DEPTH (ROW_FIFO_DEPTH),
    .DONE_FIFO_DEPTH(DONE_FIFO_DEPTH)
) u_assert (
    .clk                 (clk),
    .rst_n               (rst_n),
    .port_active         (port_active),
    .fr_pb_wr_valid      (fr_pb_wr_valid),
    .pb_fr_wr_ready      (pb_fr_wr_ready),
    .fr_pb_wr            (fr_pb_wr),
    .pb_fr_wr_done       (pb_fr_wr_done),
    .row_count_q         (row_count_q),
    .push_wanted         (push_wanted),
    .push_fits           (push_fits),
    .push_total_q        (push_total_q),
    .done_total_q        (done_total_q),
    .done_count_q        (done_count_q),
    .done_push           (done_push),
    .done_pop            (done_pop),
    .beat_start          (beat_start),
    .beat_cont           (beat_cont),
    .beat_close          (beat_close),
    .short_close         (short_close),
    .timeout_close       (timeout_close),
    .fr_sch_bf_done_valid(fr_sch_bf_done_valid),
    .fr_sch_bf_done      (fr_sch_bf_done),
    .fr_sch_ring_good    (fr_sch_ring_good),
    .cfg_ring_bfs_q      (cfg_ring_bfs_q),
    .cfg_enable_q        (cfg_enable_q),
    .in_valid_q          (in_valid_q),
    .in_start_q          (in_start_q),
    .in_z_q              (in_z_q),
    .bfn_load            (bfn_load),
    .rfn_q               (rfn_q),
    .fr_regs_rf_start    (fr_regs_rf_start)
);
