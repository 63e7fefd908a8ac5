// Checks of the control-word tunnel's uplink half, bound into every instance.
module hfh_cw_tunnel_ul_assert
  import hfh_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    regs_ul_clear,
    input logic          [NUM_PORTS-1:0]           port_on,
    input logic          [NUM_PORTS-1:0][1:0][1:0] state_q,
    input logic          [NUM_PORTS-1:0]           wp_write,
    input logic          [NUM_PORTS-1:0]           wp_buffer_q,
    input logic          [NUM_PORTS-1:0]           sp_complete,
    input logic          [NUM_PORTS-1:0]           sp_staged_q,
    input logic          [NUM_PORTS-1:0]           sp_buffer_q,
    input logic          [NUM_PORTS-1:0][1:0]      pending_q,
    input logic                                    reader_finish,
    input logic          [   PORT_W-1:0]           reader_finish_port,
    input logic                                    reader_finish_buffer,
    input logic          [NUM_PORTS-1:0]           tn_sch_cw_due,
    input hfh_ul_pick_t  [NUM_PORTS-1:0]           tn_sch_cw_pick,
    input logic          [NUM_PORTS-1:0]           sch_tn_cw_taken,
    input logic                                    dm_tn_rd_valid,
    input logic                                    tn_dm_rd_ready,
    input logic          [   PORT_W-1:0]           dm_tn_rd_port,
    input logic          [NUM_PORTS-1:0][5:0]      words_q,
    input logic                                    tn_dm_data_valid,
    input logic                                    dm_tn_data_ready,
    input hfh_msg_beat_t                           tn_dm_data
);

  localparam logic [1:0] COLLECT = 2'd1;
  localparam logic [1:0] PICKED = 2'd3;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // PICKS
    a_taken_when_due :
    assert property (@(posedge clk) disable iff (!rst_n) sch_tn_cw_taken[port] |-> tn_sch_cw_due[port])
    else $error("port %0d taken without a due message", port);

    a_pick_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      tn_sch_cw_due[port] && !sch_tn_cw_taken[port] |=> !tn_sch_cw_due[port] || $stable(
        tn_sch_cw_pick[port]
    ))
    else $error("port %0d pick changed while due", port);

    // Sequence numbers advance by one per pick and restart only with the port
    logic [SEQ_W-1:0] next_seq_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_seq_q <= '0;
      end else if (!port_on[port]) begin
        next_seq_q <= '0;
      end else if (sch_tn_cw_taken[port]) begin
        next_seq_q <= next_seq_q + 1'b1;
      end
    end

    a_seq_no_skip :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_tn_cw_taken[port] && port_on[port] |-> (tn_sch_cw_pick[port].seq == next_seq_q))
    else $error("port %0d sequence number skipped", port);

    // STAGING
    a_write_collecting :
    assert property (@(posedge clk) disable iff (!rst_n)
      wp_write[port] |-> (state_q[port][wp_buffer_q[port]] == COLLECT))
    else $error("port %0d word written into a buffer not collecting", port);

    a_complete_collecting :
    assert property (@(posedge clk) disable iff (!rst_n)
      sp_complete[port] && sp_staged_q[port] |-> (state_q[port][sp_buffer_q[port]] == COLLECT))
    else $error("port %0d quarter completed on a buffer not collecting", port);

    // A picked message keeps its buffer, also across a port off, until its read ends
    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
      a_picked_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        (state_q[port][buffer] == PICKED) && !regs_ul_clear
        && !(reader_finish && (reader_finish_port == PORT_W'(port))
             && (reader_finish_buffer == 1'(buffer)))
        |=> (state_q[port][buffer] == PICKED))
      else $error("port %0d buffer %0d freed before its read ended", port, buffer);
    end

    a_pending_room :
    assert property (@(posedge clk) disable iff (!rst_n) pending_q[port] != 2'd3)
    else $error("port %0d drop events piling up", port);
  end

  // READS
  a_read_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
    dm_tn_rd_valid && tn_dm_rd_ready && port_on[dm_tn_rd_port]
    |-> (state_q[dm_tn_rd_port][0] == PICKED) || (state_q[dm_tn_rd_port][1] == PICKED))
  else $error("read request for a port with no picked message");

  a_read_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    dm_tn_rd_valid && tn_dm_rd_ready |-> (words_q[dm_tn_rd_port] != '0))
  else $error("read request for an empty selection");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dm_tn_rd_valid && !tn_dm_rd_ready && !regs_ul_clear
    |=> regs_ul_clear || (dm_tn_rd_valid && $stable(
      dm_tn_rd_port
  )))
  else $error("read request withdrawn");

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tn_dm_data_valid && !dm_tn_data_ready && !regs_ul_clear
    |=> regs_ul_clear || (tn_dm_data_valid && $stable(
      tn_dm_data
  )))
  else $error("data beat changed while stalled");

  a_beat_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    tn_dm_data_valid |-> (tn_dm_data.nbytes != '0) && (tn_dm_data.nbytes <= 6'(ROW_BYTES))
                         && (tn_dm_data.last || (tn_dm_data.nbytes == 6'(ROW_BYTES))))
  else $error("beat not full before the last");

endmodule

bind hfh_cw_tunnel_ul hfh_cw_tunnel_ul_assert u_assert (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_ul_clear       (regs_ul_clear),
    .port_on             (port_on),
    .state_q             (state_q),
    .wp_write            (wp_write),
    .wp_buffer_q         (wp_buffer_q),
    .sp_complete         (sp_complete),
    .sp_staged_q         (sp_staged_q),
    .sp_buffer_q         (sp_buffer_q),
    .pending_q           (pending_q),
    .reader_finish       (reader_finish),
    .reader_finish_port  (reader_finish_port),
    .reader_finish_buffer(reader_finish_buffer),
    .tn_sch_cw_due       (tn_sch_cw_due),
    .tn_sch_cw_pick      (tn_sch_cw_pick),
    .sch_tn_cw_taken     (sch_tn_cw_taken),
    .dm_tn_rd_valid      (dm_tn_rd_valid),
    .tn_dm_rd_ready      (tn_dm_rd_ready),
    .dm_tn_rd_port       (dm_tn_rd_port),
    .words_q             (words_q),
    .tn_dm_data_valid    (tn_dm_data_valid),
    .dm_tn_data_ready    (dm_tn_data_ready),
    .tn_dm_data          (tn_dm_data)
);
