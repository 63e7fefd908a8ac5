// Checks of the local time and port numbering, bound into hfh_timing.
module hfh_timing_assert
  import hfh_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic                            locked_q,
  input hfh_time_t                       tim_local_time,
  input hfh_port_time_t [NUM_PORTS-1:0]  tim_tx_port_time,
  input logic           [NUM_PORTS-1:0]  tim_tx_renumber,
  input hfh_global_evt_t                 tim_regs_evt
);

  a_local_cycle_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_local_time.cycle < CYCLE_W'(BF_CYCLES) && tim_local_time.z < Z_W'(Z_COUNT));

  a_resync_when_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_regs_evt.valid |-> locked_q && tim_regs_evt.id == GCNT_TIMING_RESYNC);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_port_z_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      tim_tx_port_time[port].bf_start |-> tim_tx_port_time[port].z < Z_W'(Z_COUNT));

    // Without a renumber, BF starts keep their 87-cycle spacing.
    logic [7:0] since_start;
    logic       renumbered;  // a renumber since the last BF start
    logic       started;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_start    <= '0;
        renumbered     <= 1'b0;
        started        <= 1'b0;
      end else begin
        if (tim_tx_port_time[port].bf_start) begin
          since_start <= 8'd1;
          started     <= 1'b1;
        end else if (since_start != '1) begin
          since_start <= since_start + 8'd1;
        end
        if (tim_tx_renumber[port]) begin
          renumbered <= 1'b1;
        end else if (tim_tx_port_time[port].bf_start) begin
          renumbered <= 1'b0;
        end
      end
    end

    a_port_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
      tim_tx_port_time[port].bf_start && started && !tim_tx_renumber[port] && !renumbered
      |-> since_start == 8'(BF_CYCLES))
    else $error("port %0d BF starts %0d cycles apart", port, since_start);

    // The first BF start after a renumbering begins the BF after the one given
    // with it, unless it comes in the renumbering's own cycle. The playout sets
    // its play position at the renumbering from that rule.
    hfh_port_time_t renumbered_time;
    hfh_port_time_t renumbered_next;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        renumbered_time <= '0;
      end else if (tim_tx_renumber[port]) begin
        renumbered_time <= tim_tx_port_time[port];
      end
    end

    always_comb begin
      renumbered_next   = renumbered_time;
      renumbered_next.x = renumbered_time.x + X_W'(1'b1);
      if (renumbered_time.x == '1) begin
        if (renumbered_time.z == Z_W'(Z_COUNT - 1)) begin
          renumbered_next.z   = '0;
          renumbered_next.rfn = renumbered_time.rfn + RFN_W'(1'b1);
        end else begin
          renumbered_next.z = renumbered_time.z + Z_W'(1'b1);
        end
      end
    end

    a_renumber_next_bf :
    assert property (@(posedge clk) disable iff (!rst_n)
      tim_tx_port_time[port].bf_start && renumbered && !tim_tx_renumber[port]
      |-> tim_tx_port_time[port].rfn == renumbered_next.rfn
          && tim_tx_port_time[port].z == renumbered_next.z
          && tim_tx_port_time[port].x == renumbered_next.x)
    else $error("port %0d began a BF other than the one after its renumbering", port);

    a_renumber_locked :
    assert property (@(posedge clk) disable iff (!rst_n) tim_tx_renumber[port] |-> locked_q);
  end

endmodule

bind hfh_timing hfh_timing_assert u_timing_assert (
  .clk              (clk),
  .rst_n            (rst_n),
  .locked_q         (locked_q),
  .tim_local_time   (tim_local_time),
  .tim_tx_port_time (tim_tx_port_time),
  .tim_tx_renumber  (tim_tx_renumber),
  .tim_regs_evt     (tim_regs_evt)
);
