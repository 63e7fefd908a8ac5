// Uplink transmit scheduler, earliest deadline first over the IQ flows, control words after them.
module hfh_tx_scheduler
  import hfh_pkg::*;
  import hfh_tx_scheduler_pkg::*;
#(
    parameter int unsigned PICK_FIFO_DEPTH = 4,
    parameter int unsigned FLOWS = NUM_FLOWS  // fewer for a reduced layout only
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input hfh_port_cfg_t    [NUM_PORTS-1:0] regs_port_cfg,
    input hfh_ul_flow_ctl_t [    FLOWS-1:0] regs_ul_flow_ctl,
    input hfh_table_sel_t   [NUM_PORTS-1:0] regs_ul_table_sel,
    input logic                             regs_ul_stop,
    input logic                             regs_ul_clear,
    /* verilator lint_off UNUSEDSIGNAL */  // only the cycle within the BF is needed
    input hfh_time_t                        tim_local_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             tu_hfh_rf_start,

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
    output logic            [ UL_STAMP_W-1:0]                sch_fr_tick,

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

  localparam int unsigned EVENT_DEPTH = 2;
  localparam int unsigned PICK_CNT_W = $clog2(PICK_FIFO_DEPTH + 4) + 1;

  // BF TICKS
  // The tick counts local BF starts, so no deadline passes while local time is unlocked.
  // A pulse off schedule begins a local BF in its own cycle, while local time shows the
  // old cycle there and cycle 1 after it, so the pulse itself is counted.
  logic [UL_TICK_W-1:0] tick_q;  // local BFs begun before this cycle
  logic [UL_TICK_W-1:0] tick_next;
  logic [    KEY_W-1:0] tick_key;  // orders the deadlines
  logic [  CYCLE_W-1:0] cycle_prev_q;
  logic                 local_bf_start;

  assign local_bf_start = ((tim_local_time.cycle == '0) && (cycle_prev_q != '0))
                          || (tu_hfh_rf_start && (tim_local_time.cycle != '0));

  // A select rather than a carry-in keeps the path from the pulse pin short
  assign tick_next = local_bf_start ? tick_q + UL_TICK_W'('d1) : tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q       <= '0;
      cycle_prev_q <= '0;
    end else begin
      cycle_prev_q <= tim_local_time.cycle;
      tick_q       <= tick_next;
    end
  end

  // The framers keep the low bits of the registered tick from the cycle after a BF's last
  // beat, which is the BF of that beat. The packetizer judges a beat by the tick of its own cycle.
  assign tick_key = tick_q[KEY_W-1:0];
  assign sch_fr_tick = tick_q[UL_STAMP_W-1:0];
  assign sch_pk_tick = tick_next;

  // DUE TICKS
  // Two pulses between a BF's last beat and its done would move the tick on by two, so each
  // port steps back by the local BF starts since the beat. At most three fit in the few cycles
  // of its row writes while pulses keep to two in 161 cycles.
  logic [NUM_PORTS-1:0][KEY_W-1:0] port_tick;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic [UL_STAMP_W-1:0] starts_since;
      starts_since = tick_q[UL_STAMP_W-1:0] - fr_sch_bf_done[p].stamp;
      port_tick[p] = tick_key - KEY_W'(starts_since);
    end
  end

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
      port_event[p].tick = port_tick[p];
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
  logic [    FLOWS-1:0]            flow_active;
  logic [NUM_PORTS-1:0][FLOWS-1:0] port_flows;

  always_comb begin
    for (int unsigned f = 0; f < FLOWS; f++) begin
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
      .FLOWS      (FLOWS),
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
  logic    [    FLOWS-1:0]            flow_due_q;  // head complete and not yet picked
  logic    [    FLOWS-1:0]            flow_busy_q;  // picked and not yet advanced
  logic    [    FLOWS-1:0]            flow_have_q;  // head position known
  logic    [    FLOWS-1:0]            flow_armed_q;  // a group start arrived while active
  logic    [    FLOWS-1:0]            flow_mailbox_q;  // head position in the mailbox
  logic    [    FLOWS-1:0]            flow_started_q;  // sequence number in the head RAM
  logic    [    FLOWS-1:0]            flow_stale_q;  // due head past the overwrite limit
  logic    [    FLOWS-1:0][KEY_W-1:0] flow_deadline_q;
  logic    [    FLOWS-1:0][GEN_W-1:0] flow_gen_q;  // port breaks the head accounts for
  logic    [    FLOWS-1:0][END_W-1:0] flow_end_q;  // low bits of the head's last BF
  logic    [    FLOWS-1:0]            flow_eligible;
  logic    [    FLOWS-1:0][KEY_W-1:0] flow_key;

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

  // PICK PIPELINE
  logic                          select_valid;
  logic         [    FLOW_W-1:0] select_flow;
  logic                          pick_enable;
  logic                          s1_valid_q;
  logic                          s2_valid_q;
  logic                          s3_valid_q;
  logic         [PICK_CNT_W-1:0] pick_inflight;
  logic         [PICK_CNT_W-1:0] pick_fifo_count;
  logic                          pick_pop;
  logic                          resolve_valid;
  logic                          resolve_sent;
  logic                          resolve_next_due;
  logic                          resolve_next_stale;
  logic         [    FLOW_W-1:0] s3_flow_q;
  logic         [     KEY_W-1:0] resolve_next_deadline;
  logic         [     GEN_W-1:0] s3_next_gen_q;
  logic         [     END_W-1:0] s3_next_end_q;
  hfh_ul_pick_t                  s3_pick;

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
      for (int unsigned f = 0; f < FLOWS; f++) begin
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
            flow_deadline_q[f] <= resolve_next_deadline;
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

  for (genvar f = 0; f < FLOWS; f++) begin : g_key
    assign flow_eligible[f] = flow_active[f] && flow_due_q[f] && !flow_busy_q[f]
                              && (flow_stale_q[f] || pick_room_q);
    assign flow_key[f] = (flow_deadline_q[f] - tick_key) ^ {1'b1, {(KEY_W - 1) {1'b0}}};
  end

  // SELECTION
  // A pick also needs room in the counter queue, because a drop can follow every pick
  // and the counters take one event per cycle for all sources. A pick of stale heads only
  // needs the latter.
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
      .FLOWS(FLOWS),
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

  // PICK STAGES
  logic [NUM_PORTS-1:0] break_write;

  assign sch_regs_ul_fmt_req[UL_FMT_PICK]  = select_valid;
  assign sch_regs_ul_fmt_flow[UL_FMT_PICK] = select_flow;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_break_write
    assign break_write[p] = port_valid[p] && port_break[p] && !regs_ul_clear;
  end

  hfh_tx_scheduler_pick #(
      .PICK_FIFO_DEPTH(PICK_FIFO_DEPTH),
      .FLOWS          (FLOWS)
  ) u_pick (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_port_cfg          (regs_port_cfg),
      .regs_ul_flow_ctl       (regs_ul_flow_ctl),
      .regs_ul_table_sel      (regs_ul_table_sel),
      .regs_ul_clear          (regs_ul_clear),
      .tick_q                 (tick_q),
      .regs_sch_ul_fmt        (regs_sch_ul_fmt[UL_FMT_PICK]),
      .sch_regs_ul_offset_req (sch_regs_ul_offset_req),
      .sch_regs_ul_offset_copy(sch_regs_ul_offset_copy),
      .sch_regs_ul_offset_flow(sch_regs_ul_offset_flow),
      .regs_sch_ul_offset     (regs_sch_ul_offset),
      .fr_sch_ring_good       (fr_sch_ring_good),
      .fr_sch_next_count      (fr_sch_next_count),
      .port_newest            (port_newest),
      .port_valid             (port_valid),
      .port_gen_q             (port_gen_q),
      .break_write            (break_write),
      .port_gen               (port_gen),
      .port_pos               (port_pos),
      .port_tick              (port_tick),
      .flow_mailbox_q         (flow_mailbox_q),
      .flow_started_q         (flow_started_q),
      .flow_deadline_q        (flow_deadline_q),
      .flow_gen_q             (flow_gen_q),
      .walk_install           (walk_install),
      .walk_flow              (walk_flow),
      .walk_head              (walk_head),
      .select_valid           (select_valid),
      .select_flow            (select_flow),
      .select_stale           (!mask_room_q),
      .s1_valid_q             (s1_valid_q),
      .s2_valid_q             (s2_valid_q),
      .s3_valid_q             (s3_valid_q),
      .pick_inflight          (pick_inflight),
      .resolve_valid          (resolve_valid),
      .resolve_sent           (resolve_sent),
      .resolve_next_due       (resolve_next_due),
      .resolve_next_stale     (resolve_next_stale),
      .s3_flow_q              (s3_flow_q),
      .resolve_next_deadline  (resolve_next_deadline),
      .s3_next_gen_q          (s3_next_gen_q),
      .s3_next_end_q          (s3_next_end_q),
      .s3_pick                (s3_pick),
      .sch_regs_evt           (sch_regs_evt)
  );

  // PICK QUEUE
  logic iq_idle;

  assign iq_idle = (flow_due_q == '0) && !walk_set_due && !select_valid && !s1_valid_q && !s2_valid_q
                   && !s3_valid_q;

  hfh_tx_scheduler_queue #(
      .PICK_FIFO_DEPTH(PICK_FIFO_DEPTH)
  ) u_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_ul_stop        (regs_ul_stop),
      .regs_ul_clear       (regs_ul_clear),
      .resolve_sent        (resolve_sent),
      .s3_pick             (s3_pick),
      .iq_idle             (iq_idle),
      .tn_sch_cw_due       (tn_sch_cw_due),
      .tn_sch_cw_pick      (tn_sch_cw_pick),
      .sch_tn_cw_taken     (sch_tn_cw_taken),
      .sch_dm_pick_valid   (sch_dm_pick_valid),
      .dm_sch_pick_ready   (dm_sch_pick_ready),
      .sch_dm_pick         (sch_dm_pick),
      .dm_sch_idle         (dm_sch_idle),
      .pk_sch_room         (pk_sch_room),
      .pick_fifo_count     (pick_fifo_count),
      .pick_pop            (pick_pop),
      .sch_fr_protect_valid(sch_fr_protect_valid),
      .sch_fr_protect_count(sch_fr_protect_count)
  );

endmodule
