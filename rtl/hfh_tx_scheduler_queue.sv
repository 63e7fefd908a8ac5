// Control-word picks, the pick queue to the demapper and the ring protection of queued picks.
module hfh_tx_scheduler_queue
  import hfh_pkg::*;
#(
    parameter int unsigned PICK_FIFO_DEPTH = 4,
    localparam int unsigned PICK_CNT_W = $clog2(PICK_FIFO_DEPTH + 4) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic regs_ul_stop,
    input logic regs_ul_clear,

    // RESOLVED IQ PICKS
    input logic         resolve_sent,
    input hfh_ul_pick_t s3_pick,
    input logic         iq_idle,       // nothing of IQ due, selected or in the pick pipeline

    // CONTROL-WORD TUNNEL
    input  logic         [NUM_PORTS-1:0] tn_sch_cw_due,
    input  hfh_ul_pick_t [NUM_PORTS-1:0] tn_sch_cw_pick,
    output logic         [NUM_PORTS-1:0] sch_tn_cw_taken,

    // DEMAPPER AND PACKETIZER
    output logic                          sch_dm_pick_valid,
    input  logic                          dm_sch_pick_ready,
    output hfh_ul_pick_t                  sch_dm_pick,
    input  logic                          dm_sch_idle,
    input  logic                          pk_sch_room,
    output logic         [PICK_CNT_W-1:0] pick_fifo_count,
    output logic                          pick_pop,

    // RING PROTECTION
    output logic [NUM_PORTS-1:0]                 sch_fr_protect_valid,
    output logic [NUM_PORTS-1:0][UL_BFCNT_W-1:0] sch_fr_protect_count
);

  localparam int unsigned PROTECT_CMP_W = UL_RING_W + 1;  // protected BFs lie within R of each other

  // CONTROL-WORD PICKS
  // A control-word pick is made only while no IQ message is due, becoming due, selected or in
  // the pick pipeline, so it never meets a resolve and never passes a due IQ message. It stays
  // queued for at least one cycle, by which time the tunnel has lowered the port's due.
  // Picks run far ahead of the wire, so it also needs line room, and either an empty queue and
  // demapper or an IQ pick as the newest queue entry. In the second case its descriptor
  // follows that message's closely enough to join its frame, and it delays no later IQ
  // message by more than its own length either.
  logic              cw_idle;
  logic              cw_line_idle;
  logic              cw_join;
  logic              cw_found;
  logic              cw_push;
  logic [PORT_W-1:0] cw_port;
  logic [PORT_W-1:0] cw_last_q;  // port of the last control-word pick
  logic              newest_cw_q;  // the newest queue entry is a control-word pick

  assign cw_line_idle = (pick_fifo_count == '0) && dm_sch_idle;
  assign cw_join = (pick_fifo_count != '0) && !newest_cw_q
                   && (pick_fifo_count < PICK_CNT_W'(PICK_FIFO_DEPTH));
  assign cw_idle = !regs_ul_stop && !regs_ul_clear && iq_idle && pk_sch_room
                   && (cw_line_idle || cw_join);

  // Round robin from the port after the last one picked
  always_comb begin
    cw_found = 1'b0;
    cw_port  = cw_last_q;
    for (int unsigned step = 1; step <= NUM_PORTS; step++) begin
      logic [PORT_W-1:0] candidate;
      candidate = cw_last_q + PORT_W'(step);
      if (!cw_found && tn_sch_cw_due[candidate]) begin
        cw_found = 1'b1;
        cw_port  = candidate;
      end
    end
  end

  assign cw_push = cw_idle && cw_found;

  always_comb begin
    sch_tn_cw_taken = '0;
    sch_tn_cw_taken[cw_port] = cw_push;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_last_q <= PORT_W'(NUM_PORTS - 1);
    end else if (cw_push) begin
      cw_last_q <= cw_port;
    end
  end

  // PICK QUEUE
  localparam int unsigned PICK_PTR_W = $clog2(PICK_FIFO_DEPTH);

  hfh_ul_pick_t                  pick_fifo_q   [PICK_FIFO_DEPTH];
  logic         [PICK_PTR_W-1:0] pick_wr_ptr_q;
  logic         [PICK_PTR_W-1:0] pick_rd_ptr_q;
  logic                          pick_push;
  hfh_ul_pick_t                  pick_in;

  assign pick_push = resolve_sent || cw_push;
  assign pick_in   = cw_push ? tn_sch_cw_pick[cw_port] : s3_pick;
  assign pick_pop  = sch_dm_pick_valid && dm_sch_pick_ready;

  always_ff @(posedge clk) begin
    if (pick_push) begin
      pick_fifo_q[pick_wr_ptr_q] <= pick_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_wr_ptr_q   <= '0;
      pick_rd_ptr_q   <= '0;
      pick_fifo_count <= '0;
    end else if (regs_ul_clear) begin
      pick_wr_ptr_q   <= '0;
      pick_rd_ptr_q   <= '0;
      pick_fifo_count <= '0;
    end else begin
      pick_wr_ptr_q   <= pick_wr_ptr_q + PICK_PTR_W'(pick_push);
      pick_rd_ptr_q   <= pick_rd_ptr_q + PICK_PTR_W'(pick_pop);
      pick_fifo_count <= pick_fifo_count + PICK_CNT_W'(pick_push) - PICK_CNT_W'(pick_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_cw_q <= 1'b0;
    end else if (regs_ul_clear) begin
      newest_cw_q <= 1'b0;
    end else if (pick_push) begin
      newest_cw_q <= cw_push;
    end
  end

  assign sch_dm_pick_valid = (pick_fifo_count != '0);
  assign sch_dm_pick = pick_fifo_q[pick_rd_ptr_q];

  // RING PROTECTION
  // A message is protected from the cycle of its pick. The demapper's own protection shows a
  // taken pick two cycles late, so the last two taken picks stay covered here.
  localparam int unsigned PROTECT_TAIL = 2;
  localparam int unsigned PROTECT_HELD = PICK_FIFO_DEPTH + PROTECT_TAIL;

  if (PROTECT_HELD != 6) begin : g_held_check
    $error("the protection tree takes four queue places and two taken picks");
  end

  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [UL_BFCNT_W-1:0] count;
  } protect_t;

  function automatic protect_t protect_older(input protect_t a, input protect_t b);
    logic [PROTECT_CMP_W-1:0] diff;
    diff = PROTECT_CMP_W'(b.count) - PROTECT_CMP_W'(a.count);
    if (!a.valid) begin
      return b;
    end
    if (!b.valid) begin
      return a;
    end
    return diff[PROTECT_CMP_W-1] ? b : a;
  endfunction

  protect_t [   PROTECT_TAIL-1:0] protect_tail_q;
  protect_t [   PROTECT_HELD-1:0] protect_held;
  protect_t [      NUM_PORTS-1:0] protect_port;
  protect_t                       protect_pick;
  logic     [PICK_FIFO_DEPTH-1:0] pick_fifo_used;

  always_comb begin
    for (int unsigned i = 0; i < PICK_FIFO_DEPTH; i++) begin
      logic [PICK_PTR_W-1:0] age;
      age = PICK_PTR_W'(i) - pick_rd_ptr_q;
      pick_fifo_used[i] = (PICK_CNT_W'(age) < pick_fifo_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protect_tail_q <= '0;
    end else if (regs_ul_clear) begin
      protect_tail_q <= '0;
    end else begin
      protect_tail_q[0].valid <= pick_pop && !sch_dm_pick.cw;
      protect_tail_q[0].port  <= sch_dm_pick.port;
      protect_tail_q[0].count <= sch_dm_pick.bf_count;
      protect_tail_q[1]       <= protect_tail_q[0];
    end
  end

  assign protect_pick = '{valid: resolve_sent, port: s3_pick.port, count: s3_pick.bf_count};

  // Queue and tail come from flops, and the pick of this cycle joins last
  always_comb begin
    for (int unsigned i = 0; i < PICK_FIFO_DEPTH; i++) begin
      protect_held[i].valid = pick_fifo_used[i] && !pick_fifo_q[i].cw;
      protect_held[i].port  = pick_fifo_q[i].port;
      protect_held[i].count = pick_fifo_q[i].bf_count;
    end
    for (int unsigned i = 0; i < PROTECT_TAIL; i++) begin
      protect_held[PICK_FIFO_DEPTH+i] = protect_tail_q[i];
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      protect_t [PROTECT_HELD-1:0] candidate;
      protect_t                    port_pick;
      for (int unsigned i = 0; i < PROTECT_HELD; i++) begin
        candidate[i] = protect_held[i];
        candidate[i].valid = protect_held[i].valid && (protect_held[i].port == PORT_W'(p));
      end
      port_pick = protect_pick;
      port_pick.valid = protect_pick.valid && (protect_pick.port == PORT_W'(p));
      protect_port[p] = protect_older(
        protect_older(
          protect_older(candidate[0], candidate[1]), protect_older(candidate[2], candidate[3])
        ),
        protect_older(
          candidate[4], candidate[5])
      );
      protect_port[p] = protect_older(protect_port[p], port_pick);
      sch_fr_protect_valid[p] = protect_port[p].valid;
      sch_fr_protect_count[p] = protect_port[p].count;
    end
  end

endmodule
