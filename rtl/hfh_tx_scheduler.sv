// Uplink transmit scheduler, earliest deadline first over the IQ flows, control words after them.
module hfh_tx_scheduler
  import hfh_pkg::*;
#(
    parameter int unsigned PICK_FIFO_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input hfh_port_cfg_t    [NUM_PORTS-1:0] regs_port_cfg,
    input hfh_ul_flow_ctl_t [NUM_FLOWS-1:0] regs_ul_flow_ctl,
    input hfh_table_sel_t   [NUM_PORTS-1:0] regs_ul_table_sel,
    input logic                             regs_ul_stop,
    input logic                             regs_ul_clear,
    /* verilator lint_off UNUSEDSIGNAL */  // only the cycle within the BF is needed
    input hfh_time_t                        tim_local_time,
    /* verilator lint_on UNUSEDSIGNAL */

    // FLOW FORMAT AND OFFSET READS
    output logic                [UL_FMT_READERS-1:0]             sch_regs_ul_fmt_req,
    output logic                [UL_FMT_READERS-1:0][FLOW_W-1:0] sch_regs_ul_fmt_flow,
    input  hfh_ul_flow_fmt_t    [UL_FMT_READERS-1:0]             regs_sch_ul_fmt,
    output logic                                                 sch_regs_ul_offset_req,
    output logic                                                 sch_regs_ul_offset_copy,
    output logic                [        FLOW_W-1:0]             sch_regs_ul_offset_flow,
    input  hfh_ul_flow_offset_t                                  regs_sch_ul_offset,

    // FRAMERS
    input  logic            [NUM_PORTS-1:0]                  fr_sch_bf_done_valid,
    input  hfh_ul_bf_done_t [NUM_PORTS-1:0]                  fr_sch_bf_done,
    input  logic            [NUM_PORTS-1:0][UL_RING_MAX-1:0] fr_sch_ring_good,
    input  logic            [NUM_PORTS-1:0][ UL_BFCNT_W-1:0] fr_sch_next_count,
    output logic            [NUM_PORTS-1:0]                  sch_fr_protect_valid,
    output logic            [NUM_PORTS-1:0][ UL_BFCNT_W-1:0] sch_fr_protect_count,

    // CONTROL-WORD TUNNEL
    input  logic         [NUM_PORTS-1:0] tn_sch_cw_due,
    input  hfh_ul_pick_t [NUM_PORTS-1:0] tn_sch_cw_pick,
    output logic         [NUM_PORTS-1:0] sch_tn_cw_taken,

    // DEMAPPER AND PACKETIZER
    output logic         sch_dm_pick_valid,
    input  logic         dm_sch_pick_ready,
    output hfh_ul_pick_t sch_dm_pick,
    input  logic         dm_sch_idle,
    input  logic         pk_sch_room,

    // EVENTS
    output hfh_flow_evt_t                 sch_regs_evt,
    output logic          [UL_TICK_W-1:0] sch_pk_tick,
    input  logic                          regs_sch_evt_ready
);

  localparam int unsigned KEY_W = 9;  // deadlines and BF ticks
  localparam int unsigned MAX_N = 16;
  localparam int unsigned MAX_NLOG = 4;
  localparam int unsigned END_W = UL_RING_W + 1;  // head end bits, a signed age up to R
  localparam int unsigned RUN_W = 5;  // in-order BFs since a jump, held at MAX_N
  localparam int unsigned GEN_W = UL_RING_W + 1;  // numbering breaks per port
  localparam int unsigned BREAK_DEPTH = UL_RING_MAX;  // break positions kept per port
  localparam int unsigned BREAK_ADDR_W = UL_RING_W;
  localparam int unsigned EVENT_DEPTH = 2;
  localparam int unsigned OVERRUN_MARGIN = 2;
  localparam int unsigned OVERRUN_MARGIN_M1 = 4;
  localparam int unsigned PROTECT_CMP_W = UL_RING_W + 1;  // protected BFs lie within R of each other
  localparam int unsigned PICK_CNT_W = $clog2(PICK_FIFO_DEPTH + 4) + 1;
  localparam int unsigned BFP_BLOCKS_W = 10;  // up to 681 blocks of 12 samples
  localparam int unsigned BFP_RECIPROCAL = 5462;  // 2^16 / 12, as in bfp_msg_bytes

  // Position of a BF in the port's count, ring and numbering
  typedef struct packed {
    logic [UL_BFCNT_W-1:0] count;
    logic [UL_RING_W-1:0]  slot;
    logic [RFN_LOW_W-1:0]  rfn;
    logic [Z_W-1:0]        z;
    logic [X_W-1:0]        x;
  } bf_pos_t;

  typedef struct packed {
    bf_pos_t          pos;
    logic [RUN_W-1:0] run;
    logic [GEN_W-1:0] gen;   // breaks up to and including this BF
    logic [KEY_W-1:0] tick;
  } bf_event_t;

  // Flow head, the first BF of the next message to decide
  typedef struct packed {
    bf_pos_t          head;
    logic [SEQ_W-1:0] seq;
  } head_entry_t;

  localparam int unsigned EVENT_W = $bits(bf_event_t);
  localparam int unsigned HEAD_W = $bits(bf_pos_t);
  localparam int unsigned ENTRY_W = $bits(head_entry_t);

  // Position a given number of BFs later in the same numbering
  function automatic bf_pos_t pos_advance(input bf_pos_t pos, input logic [X_W-1:0] offset,
                                          input logic [UL_RING_W-1:0] ring_bfs);
    bf_pos_t                 next;
    logic    [  UL_RING_W:0] slot_sum;
    logic    [UL_RING_W-1:0] slot_wrap;
    logic                    wrap;
    logic    [        X_W:0] x_sum;
    slot_sum = {1'b0, pos.slot} + (UL_RING_W + 1)'(offset);
    x_sum = {1'b0, pos.x} + (X_W + 1)'(offset);
    next.count = pos.count + UL_BFCNT_W'(offset);
    slot_wrap = UL_RING_W'(slot_sum - (UL_RING_W + 1)'(ring_bfs));
    wrap = slot_sum >= (UL_RING_W + 1)'(ring_bfs);
    next.slot = wrap ? slot_wrap : UL_RING_W'(slot_sum);
    next.x = x_sum[X_W-1:0];
    next.z = pos.z;
    next.rfn = pos.rfn;
    if (x_sum[X_W]) begin
      next.z = (pos.z == Z_W'(Z_COUNT - 1)) ? '0 : pos.z + Z_W'('d1);
      if (pos.z == Z_W'(Z_COUNT - 1)) begin
        next.rfn = pos.rfn + RFN_LOW_W'('d1);
      end
    end
    return next;
  endfunction

  // Largest distance from a protected BF to a BF that the framer may still write, as the framer
  // has it. Its padded last row reaches three slots ahead at m = 1.
  function automatic logic [UL_RING_W-1:0] overwrite_limit(input logic [OPTION_W-1:0] option,
                                                           input logic [UL_RING_W-1:0] ring_bfs);
    logic mult_one;
    mult_one = (option_mult(option) == MULT_W'('d1));
    return ring_bfs - (mult_one ? UL_RING_W'(OVERRUN_MARGIN_M1) : UL_RING_W'(OVERRUN_MARGIN));
  endfunction

  // BF TICKS
  // The tick counts local BF starts, so no deadline passes while local time is unlocked.
  logic [UL_TICK_W-1:0] tick_q;  // the low KEY_W bits order the deadlines
  logic [    KEY_W-1:0] tick_key;
  logic [  CYCLE_W-1:0] cycle_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q       <= '0;
      cycle_prev_q <= '0;
    end else begin
      cycle_prev_q <= tim_local_time.cycle;
      if ((tim_local_time.cycle == '0) && (cycle_prev_q != '0)) begin
        tick_q <= tick_q + UL_TICK_W'('d1);
      end
    end
  end

  assign tick_key = tick_q[KEY_W-1:0];
  assign sch_pk_tick = tick_q;

  // PORT TRACKING
  logic      [NUM_PORTS-1:0]                 port_valid;
  logic      [NUM_PORTS-1:0]                 port_jump;
  logic      [NUM_PORTS-1:0]                 port_break;
  logic      [NUM_PORTS-1:0][     RUN_W-1:0] port_run;
  logic      [NUM_PORTS-1:0][     GEN_W-1:0] port_gen;
  bf_pos_t   [NUM_PORTS-1:0]                 port_pos;
  bf_event_t [NUM_PORTS-1:0]                 port_event;
  logic      [NUM_PORTS-1:0][   EVENT_W-1:0] port_event_bits;
  logic      [NUM_PORTS-1:0]                 port_have_q;
  logic      [NUM_PORTS-1:0][UL_BFCNT_W-1:0] port_newest_q;
  logic      [NUM_PORTS-1:0][UL_BFCNT_W-1:0] port_newest;
  logic      [NUM_PORTS-1:0][       Z_W-1:0] port_z_q;
  logic      [NUM_PORTS-1:0][       X_W-1:0] port_x_q;
  logic      [NUM_PORTS-1:0][ RFN_LOW_W-1:0] port_rfn_q;
  logic      [NUM_PORTS-1:0][     RUN_W-1:0] port_run_q;
  logic      [NUM_PORTS-1:0][     GEN_W-1:0] port_gen_q;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic [X_W-1:0] succ_x;
      logic [Z_W-1:0] succ_z;
      logic [RFN_LOW_W-1:0] succ_rfn;
      logic [RUN_W-1:0] run_step;
      succ_x   = port_x_q[p] + X_W'('d1);
      succ_z   = port_z_q[p];
      succ_rfn = port_rfn_q[p];
      if (port_x_q[p] == X_W'(RING_BFS - 1)) begin
        succ_z = (port_z_q[p] == Z_W'(Z_COUNT - 1)) ? '0 : port_z_q[p] + Z_W'('d1);
        if (port_z_q[p] == Z_W'(Z_COUNT - 1)) begin
          succ_rfn = port_rfn_q[p] + RFN_LOW_W'('d1);
        end
      end
      port_valid[p] = fr_sch_bf_done_valid[p] && regs_port_cfg[p].enable;
      port_jump[p]  = port_have_q[p]
                      && ((fr_sch_bf_done[p].bf_count != port_newest_q[p] + UL_BFCNT_W'('d1))
                          || (fr_sch_bf_done[p].z != succ_z)
                          || (fr_sch_bf_done[p].x != succ_x));
      run_step = (port_run_q[p] == RUN_W'(MAX_N)) ? port_run_q[p] : port_run_q[p] + RUN_W'('d1);
      port_run[p] = (!port_have_q[p] || port_jump[p]) ? RUN_W'('d1) : run_step;

      // A new radio frame number from the BFN control words breaks the numbering of the
      // heads already placed, like a jump, but leaves the BFs in order.
      port_break[p] = port_jump[p] || (port_have_q[p] && (fr_sch_bf_done[p].rfn != succ_rfn));
      port_gen[p] = port_gen_q[p] + GEN_W'(port_break[p]);
      port_pos[p].count = fr_sch_bf_done[p].bf_count;
      port_pos[p].slot = fr_sch_bf_done[p].ring_idx;
      port_pos[p].rfn = fr_sch_bf_done[p].rfn;
      port_pos[p].z = fr_sch_bf_done[p].z;
      port_pos[p].x = fr_sch_bf_done[p].x;
      port_event[p].pos = port_pos[p];
      port_event[p].run = port_run[p];
      port_event[p].gen = port_gen[p];
      port_event[p].tick = tick_key;
      port_event_bits[p] = port_event[p];
      port_newest[p] = port_valid[p] ? fr_sch_bf_done[p].bf_count : port_newest_q[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_have_q   <= '0;
      port_newest_q <= '0;
      port_z_q      <= '0;
      port_x_q      <= '0;
      port_rfn_q    <= '0;
      port_run_q    <= '0;
      port_gen_q    <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (regs_ul_clear || !regs_port_cfg[p].enable) begin
          port_have_q[p] <= 1'b0;
        end else if (port_valid[p]) begin
          port_have_q[p]   <= 1'b1;
          port_newest_q[p] <= fr_sch_bf_done[p].bf_count;
          port_z_q[p]      <= fr_sch_bf_done[p].z;
          port_x_q[p]      <= fr_sch_bf_done[p].x;
          port_rfn_q[p]    <= fr_sch_bf_done[p].rfn;
          port_run_q[p]    <= port_run[p];
          port_gen_q[p]    <= port_gen[p];
        end
      end
    end
  end

  // Group starts are marked as the BFs arrive, so a flow enabled while an older event
  // waits for the walker does not take that event's group.
  logic [NUM_PORTS-1:0][MAX_NLOG:0] port_group_start;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned n = 0; n <= MAX_NLOG; n++) begin
        port_group_start[p][n] = port_valid[p] && ((port_pos[p].x & ~(X_W'('1) << n)) == '0);
      end
    end
  end

  // FLOW ACTIVITY
  logic [NUM_FLOWS-1:0]                flow_active;
  logic [NUM_PORTS-1:0][NUM_FLOWS-1:0] port_flows;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
      flow_active[f] = regs_ul_flow_ctl[f].enable && regs_port_cfg[regs_ul_flow_ctl[f].port].enable
                       && !regs_ul_clear;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_flows[p][f] = flow_active[f] && (regs_ul_flow_ctl[f].port == PORT_W'(p));
      end
    end
  end

  // EVENT WALK
  logic      [NUM_PORTS-1:0] event_push;
  logic                      visit_valid;
  logic      [   FLOW_W-1:0] visit_flow;
  logic      [   PORT_W-1:0] visit_port;
  logic      [  EVENT_W-1:0] visit_event_bits;
  logic                      walk_valid;
  logic      [   FLOW_W-1:0] walk_flow;
  logic      [   PORT_W-1:0] walk_port;
  logic      [  EVENT_W-1:0] walk_event_bits;
  bf_event_t                 walk_event;

  assign event_push = regs_ul_clear ? '0 : port_valid;

  hfh_tx_scheduler_walker #(
      .EVENT_W    (EVENT_W),
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_walker (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (regs_ul_clear),
      .port_flows(port_flows),
      .event_push(event_push),
      .event_data(port_event_bits),
      .walk_valid(visit_valid),
      .walk_flow (visit_flow),
      .walk_port (visit_port),
      .walk_event(visit_event_bits)
  );

  // The step waits a cycle for the flow's BUDGET from the format file
  assign sch_regs_ul_fmt_req[UL_FMT_WALK]  = visit_valid;
  assign sch_regs_ul_fmt_flow[UL_FMT_WALK] = visit_flow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid <= 1'b0;
    end else begin
      walk_valid <= visit_valid && !regs_ul_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (visit_valid) begin
      walk_flow       <= visit_flow;
      walk_port       <= visit_port;
      walk_event_bits <= visit_event_bits;
    end
  end

  assign walk_event = bf_event_t'(walk_event_bits);

  // FLOW FLAGS
  logic    [NUM_FLOWS-1:0]            flow_due_q;  // head complete and not yet picked
  logic    [NUM_FLOWS-1:0]            flow_busy_q;  // picked and not yet advanced
  logic    [NUM_FLOWS-1:0]            flow_have_q;  // head position known
  logic    [NUM_FLOWS-1:0]            flow_armed_q;  // a group start arrived while active
  logic    [NUM_FLOWS-1:0]            flow_mailbox_q;  // head position in the mailbox
  logic    [NUM_FLOWS-1:0]            flow_started_q;  // sequence number in the head RAM
  logic    [NUM_FLOWS-1:0]            flow_stale_q;  // due head past the overwrite limit
  logic    [NUM_FLOWS-1:0][KEY_W-1:0] flow_deadline_q;
  logic    [NUM_FLOWS-1:0][GEN_W-1:0] flow_gen_q;  // port breaks the head accounts for
  logic    [NUM_FLOWS-1:0][END_W-1:0] flow_end_q;  // low bits of the head's last BF
  logic    [NUM_FLOWS-1:0]            flow_eligible;
  logic    [NUM_FLOWS-1:0][KEY_W-1:0] flow_key;

  // WALK STEP
  logic    [   NLOG_W-1:0]            walk_nlog;
  logic    [ BUDGET_W-1:0]            walk_budget;
  logic    [      X_W-1:0]            walk_n_mask;
  logic    [    RUN_W-1:0]            walk_n;
  logic                               walk_end;
  logic                               walk_complete;
  logic                               walk_idle;
  logic                               walk_update;
  logic                               walk_set_due;
  logic                               walk_install;
  logic                               walk_lose_head;
  logic                               walk_stale;
  logic    [    END_W-1:0]            walk_end_age;
  logic    [    END_W-1:0]            walk_stale_limit;
  logic    [    GEN_W-1:0]            walk_gen_diff;
  logic                               walk_newer;
  logic                               walk_current;
  logic                               walk_head_end;
  logic                               walk_head_due;
  logic    [    KEY_W-1:0]            walk_deadline;
  logic    [UL_RING_W-1:0]            walk_ring_bfs;
  logic    [  UL_RING_W:0]            walk_slot_diff;
  logic    [UL_RING_W-1:0]            walk_slot_wrap;
  bf_pos_t                            walk_head;

  assign walk_nlog = regs_ul_flow_ctl[walk_flow].n_log2;
  assign walk_budget = regs_sch_ul_fmt[UL_FMT_WALK].budget;
  assign walk_n_mask = ~(X_W'('1) << walk_nlog);
  assign walk_n = RUN_W'('d1) << walk_nlog;
  assign walk_end = (walk_event.pos.x & walk_n_mask) == walk_n_mask;
  assign walk_complete = walk_end && flow_armed_q[walk_flow] && (walk_event.run >= walk_n);
  assign walk_idle = !flow_due_q[walk_flow] && !flow_busy_q[walk_flow];
  assign walk_update = walk_valid && flow_active[walk_flow];

  // A head is stale when a break came after it was placed, and an event is stale when the
  // resolve stage has already taken it into account. The event queues hold fewer than four
  // breaks, so the sign of the break count difference tells the two apart. Only the last BF
  // of a head that is still valid completes it.
  assign walk_gen_diff = walk_event.gen - flow_gen_q[walk_flow];
  assign walk_newer = flow_have_q[walk_flow] && (walk_gen_diff != '0) && !walk_gen_diff[GEN_W-1];
  assign walk_current = flow_have_q[walk_flow] && (walk_gen_diff == '0);
  assign walk_head_end = walk_event.pos.count[END_W-1:0] == flow_end_q[walk_flow];
  assign walk_install = walk_update && walk_idle && walk_complete
                        && (!flow_have_q[walk_flow] || walk_newer);
  assign walk_head_due = walk_update && walk_idle && walk_complete && walk_current && walk_head_end;
  assign walk_set_due = walk_install || walk_head_due;
  assign walk_lose_head = walk_update && walk_idle && !walk_complete && walk_newer;
  assign walk_deadline = walk_event.tick + KEY_W'(walk_budget);

  // A due head past the overwrite limit is marked, so it can be dropped while the pick queue
  // is full. Any later pick would drop it as well, so the early drop changes no outcome. The
  // age of its last BF is signed, because the event can be older than the port's newest BF
  // that made the head due.
  assign walk_end_age = END_W'(walk_event.pos.count) - flow_end_q[walk_flow];
  assign walk_stale_limit = END_W'(overwrite_limit(
      regs_port_cfg[walk_port].option, walk_ring_bfs
  )) - END_W'(walk_n) + END_W'('d1);
  assign walk_stale = walk_update && flow_due_q[walk_flow] && !flow_busy_q[walk_flow]
                      && !walk_end_age[END_W-1] && (walk_end_age > walk_stale_limit);

  // Group start from its last BF, which shares the hyperframe
  assign walk_ring_bfs = regs_port_cfg[walk_port].ul_ring_bfs;
  assign walk_slot_diff = {1'b0, walk_event.pos.slot} - (UL_RING_W + 1)'(walk_n - RUN_W'('d1));
  assign walk_slot_wrap = UL_RING_W'(walk_slot_diff + (UL_RING_W + 1)'(walk_ring_bfs));

  always_comb begin
    walk_head.count = walk_event.pos.count - UL_BFCNT_W'(walk_n - RUN_W'('d1));
    walk_head.slot = walk_slot_diff[UL_RING_W] ? walk_slot_wrap : UL_RING_W'(walk_slot_diff);
    walk_head.rfn = walk_event.pos.rfn;
    walk_head.z = walk_event.pos.z;
    walk_head.x = walk_event.pos.x & ~walk_n_mask;
  end

  // PICK PIPELINE REGISTERS
  logic select_valid;
  logic [FLOW_W-1:0] select_flow;
  logic pick_enable;

  // Stage 1, head read
  logic s1_valid_q;
  logic s1_stale_q;  // picked while the queue had no room, so it cannot be sent
  logic [FLOW_W-1:0] s1_flow_q;

  // Stage 2, next head prepared
  logic s2_valid_q;
  logic s2_stale_q;
  logic [FLOW_W-1:0] s2_flow_q;
  logic [PORT_W-1:0] s2_port_q;
  logic [NLOG_W-1:0] s2_nlog_q;
  logic [WIDTH_W-1:0] s2_width_q;
  logic [SAMPLES_W-1:0] s2_samples_q;
  logic s2_compressed_q;
  logic [WIDTH_W-1:0] s2_mantissa_q;
  logic s2_mailbox_q;
  logic s2_started_q;
  logic [KEY_W-1:0] s2_deadline_q;
  logic [GEN_W-1:0] s2_gen_q;
  logic [GEN_W-1:0] s2_port_gen_q;
  logic [ENTRY_W-1:0] head_rd_data;
  logic [HEAD_W-1:0] mailbox_rd_data;
  logic [NUM_PORTS-1:0][HEAD_W-1:0] break_rd_data;

  // Stage 3, decision
  logic s3_valid_q;
  logic s3_stale_q;
  logic [FLOW_W-1:0] s3_flow_q;
  bf_pos_t s3_head_q;
  logic [SEQ_W-1:0] s3_seq_q;
  logic s3_skip_q;  // head cut by a break, nothing to decide
  logic [PORT_W-1:0] s3_port_q;
  logic [NLOG_W-1:0] s3_nlog_q;
  logic s3_mapped;
  logic [KEY_W-1:0] s3_deadline_q;
  logic [MAX_N-1:0][UL_RING_W-1:0] s3_slot_idx_q;
  logic [UL_BFCNT_W-1:0] s3_overwrite_limit_q;
  logic [OPTION_W-1:0] s3_option_q;
  logic [PAGE_W-1:0] s3_ring_base_q;
  logic [UL_RING_W-1:0] s3_ring_bfs_q;
  logic [17:0] s3_bits_q;  // w*k*N, half the container bits
  logic s3_compressed_q;
  logic [WIDTH_W-1:0] s3_width_q;
  logic [WIDTH_W-1:0] s3_mantissa_q;
  logic [SAMPLES_W-1:0] s3_samples_q;
  logic [BFP_BLOCKS_W-1:0] s3_blocks_q;
  logic [3:0] s3_rest_q;
  bf_pos_t s3_next_q;
  logic [GEN_W-1:0] s3_next_gen_q;
  logic s3_next_cut_q;  // a later break is known, so the next head may already be cut
  logic [END_W-1:0] s3_next_end_q;
  logic [KEY_W-1:0] s3_next_deadline_q;

  // Decision outputs
  logic resolve_valid;
  logic resolve_decided;
  logic resolve_sent;
  logic resolve_next_due;
  logic resolve_next_stale;
  logic s3_all_good;
  logic s3_overwritten;
  logic s3_pass;
  logic [UL_BFCNT_W-1:0] s3_age;  // from the next BF the framer begins
  logic [UL_BFCNT_W-1:0] s3_next_age;
  logic s3_enabled;
  hfh_ul_pick_t s3_pick;
  head_entry_t s3_entry;

  // FLAG UPDATES
  // The walker only changes flows that are neither due nor picked, and a resolve only
  // changes a picked flow, so the two never meet on one flow.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_due_q      <= '0;
      flow_busy_q     <= '0;
      flow_have_q     <= '0;
      flow_armed_q    <= '0;
      flow_mailbox_q  <= '0;
      flow_started_q  <= '0;
      flow_stale_q    <= '0;
      flow_deadline_q <= '0;
      flow_gen_q      <= '0;
      flow_end_q      <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
        // The sequence number runs on while only the port is off
        if (!regs_ul_flow_ctl[f].enable || regs_ul_clear) begin
          flow_started_q[f] <= 1'b0;
        end
        if (!flow_active[f]) begin
          flow_due_q[f]      <= 1'b0;
          flow_busy_q[f]     <= 1'b0;
          flow_have_q[f]     <= 1'b0;
          flow_armed_q[f]    <= 1'b0;
          flow_mailbox_q[f]  <= 1'b0;
          flow_stale_q[f]    <= 1'b0;
          flow_deadline_q[f] <= '0;
          flow_gen_q[f]      <= '0;
          flow_end_q[f]      <= '0;
        end else begin
          if (port_group_start[regs_ul_flow_ctl[f].port][regs_ul_flow_ctl[f].n_log2]) begin
            flow_armed_q[f] <= 1'b1;
          end
          if (walk_update && (walk_flow == FLOW_W'(f))) begin
            if (walk_set_due) begin
              flow_due_q[f]      <= 1'b1;
              flow_deadline_q[f] <= walk_deadline;
            end
            if (walk_install) begin
              flow_have_q[f]    <= 1'b1;
              flow_mailbox_q[f] <= 1'b1;
              flow_gen_q[f]     <= walk_event.gen;
              flow_end_q[f]     <= walk_event.pos.count[END_W-1:0];
            end
            if (walk_lose_head) begin
              flow_have_q[f] <= 1'b0;
            end
            if (walk_stale) begin
              flow_stale_q[f] <= 1'b1;
            end
          end
          if (select_valid && (select_flow == FLOW_W'(f))) begin
            flow_busy_q[f] <= 1'b1;
          end
          if (resolve_valid && (s3_flow_q == FLOW_W'(f))) begin
            flow_busy_q[f]     <= 1'b0;
            flow_due_q[f]      <= resolve_next_due;
            flow_stale_q[f]    <= resolve_next_stale;
            flow_have_q[f]     <= 1'b1;
            flow_mailbox_q[f]  <= 1'b0;
            flow_started_q[f]  <= 1'b1;
            flow_deadline_q[f] <= s3_next_deadline_q;
            flow_gen_q[f]      <= s3_next_gen_q;
            flow_end_q[f]      <= s3_next_end_q;
          end
        end
      end
    end
  end

  // Nine bits order the deadlines that lie within 256 BFs of now. A message overdue by more
  // sorts late, but by then its BFs have been overwritten and it will be dropped anyway.
  // While the pick queue has no room only stale heads compete, so the drops go on.
  logic pick_room;
  logic pick_room_q;  // room seen by this cycle's eligibility
  logic mask_room_q;  // room seen by the eligibility that the tree works on

  for (genvar f = 0; f < NUM_FLOWS; f++) begin : g_key
    assign flow_eligible[f] = flow_active[f] && flow_due_q[f] && !flow_busy_q[f]
                              && (flow_stale_q[f] || pick_room_q);
    assign flow_key[f] = (flow_deadline_q[f] - tick_key) ^ {1'b1, {(KEY_W - 1) {1'b0}}};
  end

  // SELECTION
  logic [PICK_CNT_W-1:0] pick_fifo_count;
  logic [PICK_CNT_W-1:0] pick_inflight;
  logic                  pick_pop;

  // Every pick in the pipeline that can be sent holds a place in the queue. A
  // pick also needs room in the counter queue, because a drop or a deadline miss
  // can follow every pick and the counters take one event per cycle for all
  // sources. A pick of stale heads only needs the latter.
  assign pick_inflight = PICK_CNT_W'(s1_valid_q && !s1_stale_q)
                         + PICK_CNT_W'(s2_valid_q && !s2_stale_q)
                         + PICK_CNT_W'(s3_valid_q && !s3_stale_q);
  assign pick_room = (pick_fifo_count - PICK_CNT_W'(pick_pop) + pick_inflight)
                     < PICK_CNT_W'(PICK_FIFO_DEPTH);
  assign pick_enable = !regs_ul_stop && !regs_ul_clear && regs_sch_evt_ready
                       && (pick_room || !mask_room_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_room_q <= 1'b0;
      mask_room_q <= 1'b0;
    end else begin
      pick_room_q <= pick_room;
      mask_room_q <= pick_room_q;
    end
  end

  hfh_tx_scheduler_select #(
      .KEY_W(KEY_W)
  ) u_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (regs_ul_clear),
      .flow_eligible(flow_eligible),
      .flow_key     (flow_key),
      .pick_enable  (pick_enable),
      .pick_valid   (select_valid),
      .pick_flow    (select_flow)
  );

  // STAGE 1
  // The format read is requested with the selection and arrives with the head
  /* verilator lint_off UNUSEDSIGNAL */  // enable and budget matter elsewhere
  hfh_ul_flow_ctl_t s1_ctl;
  hfh_ul_flow_fmt_t s1_fmt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sch_regs_ul_fmt_req[UL_FMT_PICK] = select_valid;
  assign sch_regs_ul_fmt_flow[UL_FMT_PICK] = select_flow;
  assign s1_ctl = regs_ul_flow_ctl[s1_flow_q];
  assign s1_fmt = regs_sch_ul_fmt[UL_FMT_PICK];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_stale_q <= 1'b0;
      s1_flow_q  <= '0;
    end else begin
      s1_valid_q <= select_valid;
      if (select_valid) begin
        s1_stale_q <= !mask_room_q;
        s1_flow_q  <= select_flow;
      end
    end
  end

  // HEAD STORAGE
  // The resolve writes the head RAM and the walker the mailbox, each RAM with one writer.
  hfh_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_FLOWS),
      .MACRO(1'b1)
  ) u_head_ram (
      .clk    (clk),
      .rd_req (s1_valid_q),
      .rd_addr(s1_flow_q),
      .rd_data(head_rd_data),
      .wr_req (resolve_valid),
      .wr_addr(s3_flow_q),
      .wr_data(s3_entry)
  );

  hfh_ram_1r1w #(
      .WIDTH(HEAD_W),
      .DEPTH(NUM_FLOWS),
      .MACRO(1'b1)
  ) u_mailbox_ram (
      .clk    (clk),
      .rd_req (s1_valid_q),
      .rd_addr(s1_flow_q),
      .rd_data(mailbox_rd_data),
      .wr_req (walk_install),
      .wr_addr(walk_flow),
      .wr_data(walk_head)
  );

  // BREAK POSITIONS
  // Each port keeps the first BF after each of its last BREAK_DEPTH breaks, indexed by the
  // break count. A pick reads the break that ends its head's numbering.
  logic [BREAK_ADDR_W-1:0] break_rd_addr;

  assign break_rd_addr = BREAK_ADDR_W'(flow_gen_q[s1_flow_q] + GEN_W'('d1));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_break
    logic break_write;

    assign break_write = port_valid[p] && port_break[p] && !regs_ul_clear;

    hfh_ram_1r1w #(
        .WIDTH(HEAD_W),
        .DEPTH(BREAK_DEPTH),
        .MACRO(1'b1)
    ) u_break_ram (
        .clk    (clk),
        .rd_req (s1_valid_q),
        .rd_addr(break_rd_addr),
        .rd_data(break_rd_data[p]),
        .wr_req (break_write),
        .wr_addr(BREAK_ADDR_W'(port_gen[p])),
        .wr_data(port_pos[p])
    );
  end

  // STAGE 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_stale_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !regs_ul_clear;
      s2_stale_q <= s1_stale_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_flow_q       <= s1_flow_q;
      s2_port_q       <= s1_ctl.port;
      s2_nlog_q       <= s1_ctl.n_log2;
      s2_width_q      <= s1_fmt.width;
      s2_samples_q    <= s1_fmt.samples;
      s2_compressed_q <= s1_fmt.compressed;
      s2_mantissa_q   <= s1_fmt.mantissa;
      s2_mailbox_q    <= flow_mailbox_q[s1_flow_q];
      s2_started_q    <= flow_started_q[s1_flow_q];
      s2_deadline_q   <= flow_deadline_q[s1_flow_q];
      s2_gen_q        <= flow_gen_q[s1_flow_q];
      s2_port_gen_q   <= port_gen_q[s1_ctl.port];
    end
  end

  // STAGE 3
  head_entry_t                         s2_entry;
  bf_pos_t                             s2_head;
  logic           [         SEQ_W-1:0] s2_seq;
  logic           [     UL_RING_W-1:0] s2_ring_bfs;
  logic           [    UL_BFCNT_W-1:0] s2_n;
  hfh_table_sel_t                      s2_sel;
  logic           [     RFN_LOW_W-1:0] s2_rfn_diff;
  logic                                s2_copy;
  logic           [         GEN_W-1:0] s2_gen_diff;
  logic                                s2_known;
  logic                                s2_behind;
  bf_pos_t                             s2_break;
  logic           [    UL_BFCNT_W-1:0] s2_break_dist;
  logic                                s2_cut_head;
  logic                                s2_resume;
  logic           [           X_W-1:0] s2_resume_offset;
  bf_pos_t                             s2_next;
  logic           [         GEN_W-1:0] s2_next_gen;
  logic           [         KEY_W-1:0] s2_next_delta;
  logic           [         KEY_W-1:0] s2_resume_delta;
  logic           [ MSG_SAMPLES_W-1:0] s2_nk;
  logic           [MSG_SAMPLES_W+12:0] s2_nk_scaled;
  logic           [  BFP_BLOCKS_W-1:0] s2_blocks;
  logic           [ MSG_SAMPLES_W-1:0] s2_block_samples;

  // Head from the mailbox when the walker placed it, sequence number from the head RAM
  assign s2_entry = head_entry_t'(head_rd_data);
  assign s2_head = s2_mailbox_q ? bf_pos_t'(mailbox_rd_data) : s2_entry.head;
  assign s2_seq = s2_started_q ? s2_entry.seq : '0;

  assign s2_ring_bfs = regs_port_cfg[s2_port_q].ul_ring_bfs;

  assign s2_n = UL_BFCNT_W'('d1) << s2_nlog_q;

  // The previous copy still applies to a message that starts before the flip frame
  assign s2_sel = regs_ul_table_sel[s2_port_q];
  assign s2_rfn_diff = s2_head.rfn - s2_sel.flip_rfn;
  assign s2_copy = (s2_sel.pending && s2_rfn_diff[RFN_LOW_W-1]) ? !s2_sel.active : s2_sel.active;

  // Breaks since the head was placed. The groups before the first of them are decided in
  // order, then the flow goes on at the first aligned group after it, one break per pick. A
  // head that the break cuts or renumbers is passed over without a decision, and the group
  // after a renumbering is taken again with its new number. A resumed head can lie behind
  // the next break when no group fitted between.
  // The break count is taken at stage 1, so a break written in that cycle is left to the
  // walker, whose first step for it comes after this pick has resolved.
  assign s2_gen_diff = s2_port_gen_q - s2_gen_q;
  assign s2_known = (s2_gen_diff != '0);
  assign s2_break = bf_pos_t'(break_rd_data[s2_port_q]);
  assign s2_break_dist = s2_break.count - s2_head.count;
  assign s2_behind = s2_break_dist[UL_BFCNT_W-1];
  assign s2_cut_head = s2_known && (s2_behind || (s2_break_dist < s2_n));
  assign s2_resume = s2_known && (s2_behind || (s2_break_dist < (s2_n << 1)));
  assign s2_resume_offset = (X_W'('0) - s2_break.x) & ~(X_W'('1) << s2_nlog_q);

  // The next head's deadline follows this one's by the BFs between them
  assign s2_resume_delta = KEY_W'(s2_break_dist) + KEY_W'(s2_resume_offset);
  assign s2_next_delta = s2_resume ? s2_resume_delta : KEY_W'(s2_n);

  always_comb begin
    if (s2_resume) begin
      s2_next     = pos_advance(s2_break, s2_resume_offset, s2_ring_bfs);
      s2_next_gen = s2_gen_q + GEN_W'('d1);
    end else begin
      s2_next     = pos_advance(s2_head, X_W'(s2_n), s2_ring_bfs);
      s2_next_gen = s2_gen_q;
    end
  end

  // Compressed size, split over two stages
  assign s2_nk = MSG_SAMPLES_W'(s2_samples_q) << s2_nlog_q;
  assign s2_nk_scaled = (MSG_SAMPLES_W + 13)'(s2_nk) * (MSG_SAMPLES_W + 13)'(BFP_RECIPROCAL);
  assign s2_blocks = BFP_BLOCKS_W'(s2_nk_scaled >> 16);
  assign s2_block_samples = (MSG_SAMPLES_W'(s2_blocks) << 3) + (MSG_SAMPLES_W'(s2_blocks) << 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_stale_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !regs_ul_clear;
      s3_stale_q <= s2_stale_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_flow_q <= s2_flow_q;
      s3_head_q <= s2_head;
      s3_seq_q <= s2_seq;
      s3_skip_q <= s2_cut_head;
      s3_port_q <= s2_port_q;
      s3_nlog_q <= s2_nlog_q;
      s3_deadline_q <= s2_deadline_q;
      s3_option_q <= regs_port_cfg[s2_port_q].option;
      s3_ring_base_q <= regs_port_cfg[s2_port_q].ul_ring_base;
      s3_ring_bfs_q <= s2_ring_bfs;
      s3_overwrite_limit_q <= UL_BFCNT_W'(overwrite_limit(
          regs_port_cfg[s2_port_q].option, s2_ring_bfs
      ));
      s3_bits_q <= (18'(s2_width_q) * 18'(s2_samples_q)) << s2_nlog_q;
      s3_compressed_q <= s2_compressed_q;
      s3_width_q <= s2_width_q;
      s3_mantissa_q <= s2_mantissa_q;
      s3_samples_q <= s2_samples_q;
      s3_blocks_q <= s2_blocks;
      s3_rest_q <= 4'(s2_nk - s2_block_samples);
      s3_next_q <= s2_next;
      s3_next_gen_q <= s2_next_gen;
      s3_next_cut_q <= (s2_next_gen != s2_port_gen_q);
      s3_next_end_q <= END_W'(s2_next.count + s2_n - UL_BFCNT_W'('d1));
      s3_next_deadline_q <= s2_deadline_q + s2_next_delta;
      for (int unsigned i = 0; i < MAX_N; i++) begin
        logic [UL_RING_W:0] sum;
        sum = {1'b0, s2_head.slot} + (UL_RING_W + 1)'(i);
        s3_slot_idx_q[i] <= (sum >= (UL_RING_W + 1)'(s2_ring_bfs))
                            ? UL_RING_W'(sum - (UL_RING_W + 1)'(s2_ring_bfs)) : UL_RING_W'(sum);
      end
    end
  end

  // DECISION
  logic [UL_RING_MAX-1:0] s3_ring_good;
  logic [ UL_BFCNT_W-1:0] s3_n;

  assign s3_ring_good = fr_sch_ring_good[s3_port_q];
  assign s3_n = UL_BFCNT_W'('d1) << s3_nlog_q;

  // A flow disabled while its pick is in flight loses the pick
  assign s3_enabled = regs_ul_flow_ctl[s3_flow_q].enable && regs_port_cfg[s3_port_q].enable;

  // Offset and mapping in the copy of the head's radio frame, read at stage 2. The pick keeps
  // them, so a table check that rewrites that copy later cannot change the message.
  assign sch_regs_ul_offset_req = s2_valid_q;
  assign sch_regs_ul_offset_copy = s2_copy;
  assign sch_regs_ul_offset_flow = s2_flow_q;
  assign s3_mapped = regs_sch_ul_offset.mapped;

  always_comb begin
    s3_all_good = 1'b1;
    for (int unsigned i = 0; i < MAX_N; i++) begin
      if ((i < (1 << s3_nlog_q)) && !s3_ring_good[s3_slot_idx_q[i]]) begin
        s3_all_good = 1'b0;
      end
    end
  end

  // The head is lost once the framer has begun a BF past the limit. A BF that begins in the
  // cycle of the pick already sees the pick's protection and is discarded instead.
  assign s3_age = fr_sch_next_count[s3_port_q] - s3_head_q.count;
  assign s3_overwritten = (s3_age > s3_overwrite_limit_q + UL_BFCNT_W'('d1));
  assign s3_pass = s3_all_good && !s3_overwritten && s3_mapped;

  // The next message is complete once the port has reached its last BF
  assign s3_next_age = port_newest[s3_port_q] - s3_next_q.count;
  assign resolve_valid = s3_valid_q && !regs_ul_clear && s3_enabled;
  assign resolve_decided = resolve_valid && !s3_skip_q;
  assign resolve_sent = resolve_decided && s3_pass;
  // A next head with a later break already known is due at once, even if its last BF never
  // came. The walker has passed the events of that break, so the next pick must look at it.
  assign resolve_next_due = s3_next_cut_q
                            || (!s3_next_age[UL_BFCNT_W-1]
                                && (s3_next_age >= s3_n - UL_BFCNT_W'('d1)));
  assign resolve_next_stale = resolve_next_due && !s3_next_age[UL_BFCNT_W-1]
                              && (s3_next_age > s3_overwrite_limit_q);

  always_comb begin
    s3_entry.head = s3_next_q;
    s3_entry.seq  = resolve_sent ? s3_seq_q + SEQ_W'('d1) : s3_seq_q;
  end

  // The deadline leaves as a wide tick, because the message can wait for the MAC far longer
  // than nine bits order. A deadline can lie 256 ticks ahead at the pick (BUDGET 255 on a
  // head made due early), so the slack counts as ahead up to 256 and as overdue from 257.
  localparam int unsigned SLACK_AHEAD_MAX = 256;

  logic [    KEY_W-1:0] s3_slack;
  logic                 s3_overdue;
  logic [UL_TICK_W-1:0] s3_deadline_wide;

  assign s3_slack = s3_deadline_q - tick_key;
  assign s3_overdue = (s3_slack > KEY_W'(SLACK_AHEAD_MAX));
  assign s3_deadline_wide = tick_q + {{(UL_TICK_W - KEY_W) {s3_overdue}}, s3_slack};

  logic [MSG_BYTE_W-1:0] s3_block_bytes;
  logic [MSG_BYTE_W-1:0] s3_rest_bits;
  logic [MSG_BYTE_W-1:0] s3_rest_round;
  logic [MSG_BYTE_W-1:0] s3_rest_bytes;
  logic [MSG_BYTE_W-1:0] s3_wire_bytes;

  // Data bytes on the wire
  assign s3_block_bytes = MSG_BYTE_W'('d1) + MSG_BYTE_W'('d3) * MSG_BYTE_W'(s3_mantissa_q);
  assign s3_rest_bits = MSG_BYTE_W'('d2) * MSG_BYTE_W'(s3_rest_q) * MSG_BYTE_W'(s3_mantissa_q);
  assign s3_rest_round = (s3_rest_bits + MSG_BYTE_W'('d7)) >> 3;
  assign s3_rest_bytes = (s3_rest_q != '0) ? MSG_BYTE_W'('d1) + s3_rest_round : '0;
  assign s3_wire_bytes = s3_compressed_q
                         ? MSG_BYTE_W'(s3_blocks_q) * s3_block_bytes + s3_rest_bytes
                         : MSG_BYTE_W'((s3_bits_q + 18'd3) >> 2);

  always_comb begin
    s3_pick            = '0;
    s3_pick.flow       = s3_flow_q;
    s3_pick.cw         = 1'b0;
    s3_pick.port       = s3_port_q;
    s3_pick.ring_idx   = s3_head_q.slot;
    s3_pick.bf_count   = s3_head_q.count;
    s3_pick.seq        = s3_seq_q;
    s3_pick.rfn        = s3_head_q.rfn;
    s3_pick.z          = s3_head_q.z;
    s3_pick.x          = s3_head_q.x;
    s3_pick.data_bytes = s3_wire_bytes;
    s3_pick.compressed = s3_compressed_q;
    s3_pick.width      = s3_width_q;
    s3_pick.mantissa   = s3_mantissa_q;
    s3_pick.samples    = s3_samples_q;
    s3_pick.n_log2     = s3_nlog_q;
    s3_pick.offset     = regs_sch_ul_offset.offset;
    s3_pick.option     = s3_option_q;
    s3_pick.ring_base  = s3_ring_base_q;
    s3_pick.ring_bfs   = s3_ring_bfs_q;
    s3_pick.deadline   = s3_deadline_wide;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_regs_evt <= '0;
    end else begin
      sch_regs_evt.valid <= resolve_decided && !s3_pass;
      sch_regs_evt.id    <= CNT_UL_DROPPED;
      sch_regs_evt.flow  <= s3_flow_q;
    end
  end

  // CONTROL-WORD PICKS
  // A control-word pick goes into an empty queue, and only while no IQ message is due,
  // becoming due, selected or in the pick pipeline, so it never meets a resolve. It stays
  // queued for at least one cycle, by which time the tunnel has lowered the port's due.
  // Picks run far ahead of the wire, so a control-word pick also waits for an empty demapper
  // and a packetizer with line room. Otherwise it would queue in front of later IQ messages.
  logic              cw_idle;
  logic              cw_found;
  logic              cw_push;
  logic [PORT_W-1:0] cw_port;
  logic [PORT_W-1:0] cw_last_q;  // port of the last control-word pick

  assign cw_idle = !regs_ul_stop && !regs_ul_clear && (flow_due_q == '0) && !walk_set_due
                   && !select_valid && !s1_valid_q && !s2_valid_q && !s3_valid_q
                   && (pick_fifo_count == '0) && dm_sch_idle && pk_sch_room;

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

  assign protect_pick = '{valid: resolve_sent, port: s3_port_q, count: s3_head_q.count};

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
