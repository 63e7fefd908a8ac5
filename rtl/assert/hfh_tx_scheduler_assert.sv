// Checks of the uplink transmit scheduler.
module hfh_tx_scheduler_assert
  import hfh_pkg::*;
#(
    parameter int unsigned PICK_FIFO_DEPTH = 4,
    parameter int unsigned EVENT_DEPTH = 2,
    parameter int unsigned GEN_W = 7,
    parameter int unsigned BREAK_DEPTH = 64,
    parameter int unsigned KEY_W = 9,
    parameter int unsigned END_W = 7,
    localparam int unsigned PICK_CNT_W = $clog2(PICK_FIFO_DEPTH + 4) + 1,
    localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input hfh_port_cfg_t [NUM_PORTS-1:0] regs_port_cfg,
    input hfh_ul_flow_ctl_t [NUM_FLOWS-1:0] regs_ul_flow_ctl,
    input logic regs_ul_clear,
    input logic regs_ul_stop,
    input logic sch_dm_pick_valid,
    input logic dm_sch_pick_ready,
    input hfh_ul_pick_t sch_dm_pick,
    input logic dm_sch_idle,
    input logic pk_sch_room,
    input logic [NUM_FLOWS-1:0] flow_eligible,
    input logic select_valid,
    input logic [FLOW_W-1:0] select_flow,
    input logic resolve_valid,
    input logic [FLOW_W-1:0] s3_flow_q,
    input logic pick_push,
    input logic cw_push,
    input logic [NUM_PORTS-1:0] tn_sch_cw_due,
    input logic [NUM_PORTS-1:0] sch_tn_cw_taken,
    input logic s3_stale_q,
    input logic s2_valid_q,
    input logic [GEN_W-1:0] s2_gen_diff,
    /* verilator lint_off UNUSEDSIGNAL */  // flow, port and sequence number only
    input hfh_ul_pick_t s3_pick,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pick_pop,
    input logic [PICK_CNT_W-1:0] pick_fifo_count,
    input logic [PICK_CNT_W-1:0] pick_inflight,
    input logic newest_cw,
    input logic [NUM_FLOWS-1:0] flow_due_q,
    input logic [NUM_FLOWS-1:0] flow_busy_q,
    input logic [NUM_FLOWS-1:0] flow_have_q,
    input logic walk_valid,
    input logic [FLOW_W-1:0] walk_flow,
    input logic walk_set_due,
    input logic walk_update,
    input logic [GEN_W-1:0] walk_gen_diff,
    input logic walk_lose_head,
    input logic [NUM_PORTS-1:0] event_push,
    input logic [NUM_PORTS-1:0][EVENT_COUNT_W-1:0] event_count,
    input logic resolve_decided,
    input logic resolve_sent,
    input logic s3_pass,
    input logic [PICK_FIFO_DEPTH-1:0] pick_fifo_used,
    input hfh_ul_pick_t pick_fifo_q[PICK_FIFO_DEPTH],
    input logic [NUM_PORTS-1:0] sch_fr_protect_valid,
    input logic [NUM_PORTS-1:0][UL_BFCNT_W-1:0] sch_fr_protect_count,
    /* verilator lint_off UNUSEDSIGNAL */  // BF count only
    input hfh_ul_bf_done_t [NUM_PORTS-1:0] fr_sch_bf_done,
    input logic [UL_TICK_W-1:0] tick_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_PORTS-1:0][KEY_W-1:0] port_tick,
    input logic [CYCLE_W-1:0] local_cycle,
    input logic tu_hfh_rf_start,
    input logic [UL_TICK_W-1:0] sch_pk_tick,
    input logic s3_next_complete,
    input logic [END_W-1:0] s3_next_end_q,
    input logic [KEY_W-1:0] resolve_next_deadline,
    input logic [KEY_W-1:0] s3_next_tick,
    input logic resolve_next_stale
);

  // Flows with a pick between selection and resolution
  logic [NUM_FLOWS-1:0] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (regs_ul_clear) begin
      in_flight_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FLOWS; f++) begin
        if (!regs_ul_flow_ctl[f].enable || !regs_port_cfg[regs_ul_flow_ctl[f].port].enable) begin
          in_flight_q[f] <= 1'b0;
        end
      end
      if (resolve_valid) begin
        in_flight_q[s3_flow_q] <= 1'b0;
      end
      if (select_valid) begin
        in_flight_q[select_flow] <= 1'b1;
      end
    end
  end

  // SEQUENCE NUMBERS
  // Every message queued for sending carries the flow's next number, 0 after the flow's
  // enable or a clear. A port switched off and on again does not restart it.
  logic [NUM_FLOWS-1:0][SEQ_W-1:0] next_seq_q;
  logic                            seq_in_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FLOWS; f++) begin
        if (regs_ul_clear || !regs_ul_flow_ctl[f].enable) begin
          next_seq_q[f] <= '0;
        end
      end
      if (pick_push && !cw_push && !regs_ul_clear) begin
        next_seq_q[s3_pick.flow] <= s3_pick.seq + SEQ_W'(1'b1);
      end
    end
  end

  assign seq_in_order = (s3_pick.seq == next_seq_q[s3_pick.flow]);

  a_seq_no_skip :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    pick_push && !cw_push |-> seq_in_order)
  else $error("uplink sequence number skipped or repeated");

  // SELECTION
  // The tree works on the eligibility registered a cycle earlier, so a flow
  // disabled in the cycle of its pick is picked and then dropped at stage 3.
  logic [NUM_FLOWS-1:0] flow_eligible_q;

  always_ff @(posedge clk) begin
    flow_eligible_q <= flow_eligible;
  end

  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) select_valid |-> flow_eligible_q[select_flow])
  else $error("scheduler picked a flow that was not due");

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    select_valid |-> !in_flight_q[select_flow])
  else $error("flow picked again before its state advanced");

  a_no_pick_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ul_stop |-> !select_valid);

  // PICK QUEUE
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    pick_push && !pick_pop |-> pick_fifo_count < PICK_CNT_W'(PICK_FIFO_DEPTH))
  else $error("pick queue overflow");

  // A pick taken while the queue had no room is always a drop
  a_stale_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    pick_push && !cw_push |-> !s3_stale_q)
  else $error("a pick taken without room in the queue was sent");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_fifo_count + pick_inflight <= PICK_CNT_W'(PICK_FIFO_DEPTH))
  else $error("more picks in flight than the queue can take");

  a_pick_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    sch_dm_pick_valid && !dm_sch_pick_ready |=> sch_dm_pick_valid && $stable(
      sch_dm_pick
  ))
  else $error("pick withdrawn or changed before it was accepted");

  // A compressed pick carries the compressed size
  a_compressed_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_dm_pick_valid && sch_dm_pick.compressed |-> sch_dm_pick.data_bytes == bfp_msg_bytes(
      MSG_SAMPLES_W'(sch_dm_pick.samples) << sch_dm_pick.n_log2, sch_dm_pick.mantissa
  ))
  else $error("compressed pick with a wrong data size");

  // FLOW FLAGS
  a_resolve_busy :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    resolve_valid |-> flow_busy_q[s3_flow_q])
  else $error("resolve of a flow that was not picked");

  a_due_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) flow_due_q == (flow_due_q & flow_have_q))
  else $error("flow due without a head position");

  a_walk_idle_only :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    (walk_set_due || walk_lose_head) |-> walk_valid && !flow_busy_q[walk_flow]
        && !flow_due_q[walk_flow])
  else $error("walker changed a flow that is due or picked");

  // BREAK POSITIONS
  // Stale heads are dropped as they leave the ring, so no waiting flow falls more breaks
  // behind its port than the break RAM holds. The walker's events can also be up to three
  // breaks older than a flow.
  a_break_kept :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    s2_valid_q |-> s2_gen_diff <= GEN_W'(BREAK_DEPTH))
  else $error("break position of a pick already overwritten");

  a_walk_break_kept :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    walk_update && flow_have_q[walk_flow] |->
        (walk_gen_diff < GEN_W'(BREAK_DEPTH)) || (walk_gen_diff >= GEN_W'((1 << GEN_W) - 3)))
  else $error("flow %0d more breaks behind its port than the walker can order", walk_flow);

  // EVENT QUEUES
  // The walker covers every flow once per BF, so a port never has more events waiting.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_event
    a_event_room :
    assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
      event_push[p] |-> event_count[p] < EVENT_COUNT_W'(EVENT_DEPTH))
    else $error("BF-done event queue of port %0d overflows", p);
  end

  // CONTROL-WORD PICKS
  a_cw_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sch_tn_cw_taken))
  else $error("control-word pick taken from two ports at once");

  a_cw_taken_due :
  assert property (@(posedge clk) disable iff (!rst_n) (sch_tn_cw_taken & ~tn_sch_cw_due) == '0)
  else $error("control-word pick taken from a port that was not due");

  // Nothing of IQ may be due or in the pipeline, also in the cycle a flow becomes due
  a_cw_after_iq :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_tn_cw_taken != '0) |-> (flow_due_q == '0) && !walk_set_due && !select_valid
                                && (pick_inflight == '0) && !regs_ul_stop && !regs_ul_clear)
  else $error("control-word pick while an IQ message was due or waiting");

  // Line room, and an idle queue and demapper or an IQ pick to join as the newest entry
  a_cw_line_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_tn_cw_taken != '0) |-> pk_sch_room
        && (((pick_fifo_count == '0) && dm_sch_idle) || ((pick_fifo_count != '0) && !newest_cw)))
  else $error("control-word pick without line room or an IQ message to join");

  a_cw_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cw_push |-> !resolve_valid)
  else $error("control-word pick met a resolve");

  // The tunnel lowers due one cycle after the pulse, so a port is never taken twice in a row
  a_cw_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_tn_cw_taken != '0) |=> (sch_tn_cw_taken == '0))
  else $error("control-word picks in consecutive cycles");

  // RING PROTECTION
  // Every IQ pick in the queue, and the one being queued, is covered by its port's protection
  logic pick_covered;

  always_comb begin
    logic [UL_BFCNT_W-1:0] ahead;
    pick_covered = 1'b1;
    for (int unsigned i = 0; i < PICK_FIFO_DEPTH; i++) begin
      ahead = pick_fifo_q[i].bf_count - sch_fr_protect_count[pick_fifo_q[i].port];
      if (pick_fifo_used[i] && !pick_fifo_q[i].cw
          && (!sch_fr_protect_valid[pick_fifo_q[i].port] || ahead[UL_BFCNT_W-1])) begin
        pick_covered = 1'b0;
      end
    end
    ahead = s3_pick.bf_count - sch_fr_protect_count[s3_pick.port];
    if (resolve_sent) begin
      if (!sch_fr_protect_valid[s3_pick.port] || ahead[UL_BFCNT_W-1]) begin
        pick_covered = 1'b0;
      end
    end
  end

  a_pick_protected :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear) pick_covered)
  else $error("a queued pick is not protected in its ring");

  // A pick made without queue room is stale, so it is never sent
  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    resolve_decided && s3_stale_q |-> !s3_pass)
  else $error("a stale pick passed its checks");

  a_cw_pick_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_dm_pick_valid && sch_dm_pick.cw |-> (sch_dm_pick.flow == FLOW_W'(sch_dm_pick.port))
                                            && !sch_dm_pick.compressed)
  else $error("control-word pick with a flow other than its port or compressed");

  // LOCAL BF TICKS
  // Once a pulse has locked local time, every cycle 0 of local time and every pulse begins a
  // local BF, and the tick of that cycle is one above the tick before it.
  logic locked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
    end else if (tu_hfh_rf_start) begin
      locked_q <= 1'b1;
    end
  end

  a_tick_local_bf :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_pk_tick - tick_q == UL_TICK_W'(locked_q && (tu_hfh_rf_start || (local_cycle == '0))))
  else
    $error(
        "tick %0d after %0d in local cycle %0d with pulse %b",
        sch_pk_tick,
        tick_q,
        local_cycle,
        tu_hfh_rf_start
    );

  // Due tick of each BF done, kept by BF count
  logic [NUM_PORTS-1:0][(1 << END_W)-1:0][KEY_W-1:0] done_tick_q;
  logic [KEY_W-1:0] next_done_tick;
  logic [KEY_W-1:0] next_slack;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (event_push[p]) begin
        done_tick_q[p][fr_sch_bf_done[p].bf_count[END_W-1:0]] <= port_tick[p];
      end
    end
  end

  assign next_done_tick = (event_push[s3_pick.port]
                           && (fr_sch_bf_done[s3_pick.port].bf_count[END_W-1:0] == s3_next_end_q))
                          ? port_tick[s3_pick.port] : done_tick_q[s3_pick.port][s3_next_end_q];
  assign next_slack = resolve_next_deadline - next_done_tick;

  // The done tick read back from the ring slot is the one recorded for that BF, unless a
  // later BF has taken the slot, and then the head is stale and will be dropped
  a_next_tick_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    resolve_valid && s3_next_complete && !resolve_next_stale |-> s3_next_tick == next_done_tick)
  else
    $error(
        "flow %0d next head done tick %0d read back, %0d recorded",
        s3_flow_q,
        s3_next_tick,
        next_done_tick
    );

  // A head already complete at the resolve is due from its own last BF, never earlier
  a_next_deadline_own_bf :
  assert property (@(posedge clk) disable iff (!rst_n)
    resolve_valid && s3_next_complete |-> !next_slack[KEY_W-1])
  else
    $error(
        "flow %0d next deadline %0d before its last BF's done tick %0d",
        s3_flow_q,
        resolve_next_deadline,
        next_done_tick
    );

endmodule

bind hfh_tx_scheduler hfh_tx_scheduler_assert #(
    .PICK_FIFO_DEPTH(PICK_FIFO_DEPTH),
    .EVENT_DEPTH    (EVENT_DEPTH),
    .GEN_W          (hfh_tx_scheduler_pkg::GEN_W),
    .BREAK_DEPTH    (hfh_tx_scheduler_pkg::BREAK_DEPTH),
    .KEY_W          (hfh_tx_scheduler_pkg::KEY_W),
    .END_W          (hfh_tx_scheduler_pkg::END_W)
) u_assert (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_port_cfg        (regs_port_cfg),
    .regs_ul_flow_ctl     (regs_ul_flow_ctl),
    .regs_ul_clear        (regs_ul_clear),
    .regs_ul_stop         (regs_ul_stop),
    .sch_dm_pick_valid    (sch_dm_pick_valid),
    .dm_sch_pick_ready    (dm_sch_pick_ready),
    .sch_dm_pick          (sch_dm_pick),
    .dm_sch_idle          (dm_sch_idle),
    .pk_sch_room          (pk_sch_room),
    .flow_eligible        (flow_eligible),
    .select_valid         (select_valid),
    .select_flow          (select_flow),
    .resolve_valid        (resolve_valid),
    .s3_flow_q            (s3_flow_q),
    .pick_push            (u_queue.pick_push),
    .cw_push              (u_queue.cw_push),
    .tn_sch_cw_due        (tn_sch_cw_due),
    .sch_tn_cw_taken      (sch_tn_cw_taken),
    .s3_stale_q           (u_pick.s3_stale_q),
    .s2_valid_q           (u_pick.s2_valid_q),
    .s2_gen_diff          (u_pick.s2_gen_diff),
    .s3_pick              (s3_pick),
    .pick_pop             (pick_pop),
    .pick_fifo_count      (pick_fifo_count),
    .pick_inflight        (pick_inflight),
    .newest_cw            (u_queue.newest_cw_q),
    .flow_due_q           (flow_due_q),
    .flow_busy_q          (flow_busy_q),
    .flow_have_q          (flow_have_q),
    .walk_valid           (walk_valid),
    .walk_flow            (walk_flow),
    .walk_set_due         (walk_set_due),
    .walk_update          (walk_update),
    .walk_gen_diff        (walk_gen_diff),
    .walk_lose_head       (walk_lose_head),
    .event_push           (port_valid),
    .event_count          (u_walker.queue_count_q),
    .resolve_decided      (u_pick.resolve_decided),
    .resolve_sent         (resolve_sent),
    .s3_pass              (u_pick.s3_pass),
    .pick_fifo_used       (u_queue.pick_fifo_used),
    .pick_fifo_q          (u_queue.pick_fifo_q),
    .sch_fr_protect_valid (sch_fr_protect_valid),
    .sch_fr_protect_count (sch_fr_protect_count),
    .fr_sch_bf_done       (fr_sch_bf_done),
    .tick_q               (tick_q),
    .port_tick            (port_tick),
    .local_cycle          (tim_local_time.cycle),
    .tu_hfh_rf_start      (tu_hfh_rf_start),
    .sch_pk_tick          (sch_pk_tick),
    .s3_next_complete     (u_pick.s3_next_complete),
    .s3_next_end_q        (s3_next_end_q),
    .resolve_next_deadline(resolve_next_deadline),
    .s3_next_tick         (u_pick.s3_next_tick),
    .resolve_next_stale   (resolve_next_stale)
);

// Due tick of every BF done against the local BF of its last beat.
module hfh_ul_due_assert
  import hfh_pkg::*;
#(
    parameter int unsigned DONE_FIFO_DEPTH = 4,
    parameter int unsigned KEY_W = 9,
    localparam int unsigned DONE_PTR_W = $clog2(DONE_FIFO_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic regs_ul_clear,
    input logic tu_hfh_rf_start,
    input logic [UL_TICK_W-1:0] tick_q,

    // FRAMER DONE QUEUES
    input logic [NUM_PORTS-1:0] done_push,
    input logic [NUM_PORTS-1:0] beat_close,  // the push closes a BF at its last beat
    input logic [NUM_PORTS-1:0][DONE_PTR_W-1:0] done_wr_ptr,
    input logic [NUM_PORTS-1:0] done_pop,
    input logic [NUM_PORTS-1:0][DONE_PTR_W-1:0] done_rd_ptr,

    // SCHEDULER EVENTS
    input logic [NUM_PORTS-1:0] event_push,
    input logic [NUM_PORTS-1:0][KEY_W-1:0] port_tick
);

  localparam int unsigned PULSE_SPAN = 161;

  typedef struct packed {
    logic                 exact;
    logic [UL_TICK_W-1:0] tick;   // local BF of the last beat
    logic [31:0]          cycle;
  } close_t;

  logic   [31:0] cycle_q;
  logic   [31:0] pulse_cycle_q       [2];
  logic   [ 1:0] pulse_seen_q;
  logic   [31:0] dense_cycle_q;  // third pulse within the span
  logic          dense_seen_q;

  // PULSE SPACING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q      <= '0;
      pulse_seen_q <= '0;
      dense_seen_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      if (tu_hfh_rf_start) begin
        pulse_cycle_q[0] <= cycle_q;
        pulse_cycle_q[1] <= pulse_cycle_q[0];
        pulse_seen_q     <= {pulse_seen_q[0], 1'b1};
        if (pulse_seen_q[1] && (cycle_q - pulse_cycle_q[1] < 32'(PULSE_SPAN))) begin
          dense_seen_q  <= 1'b1;
          dense_cycle_q <= cycle_q;
        end
      end
    end
  end

  // SHADOW OF THE DONE QUEUES
  close_t [NUM_PORTS-1:0][DONE_FIFO_DEPTH-1:0] close_q;
  close_t [NUM_PORTS-1:0]                      popped_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (done_push[p]) begin
        close_q[p][done_wr_ptr[p]] <= '{exact: beat_close[p], tick: tick_q, cycle: cycle_q};
      end
      if (done_pop[p]) begin
        popped_q[p] <= close_q[p][done_rd_ptr[p]];
      end
    end
  end

  // DUE TICK
  // The judging is promised exact only while pulses keep to two in any 161 cycles
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [KEY_W-1:0] due_after;
    logic             spaced;

    assign due_after = port_tick[p] - popped_q[p].tick[KEY_W-1:0];
    assign spaced = !dense_seen_q || (dense_cycle_q + 32'(PULSE_SPAN) < popped_q[p].cycle);

    a_due_tick_of_last_beat :
    assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
      event_push[p] && popped_q[p].exact && spaced |-> (due_after <= KEY_W'('d1)))
    else
      $error(
          "port %0d BF done due in tick %0d, last beat in local BF %0d",
          p,
          port_tick[p],
          popped_q[p].tick[KEY_W-1:0]
      );
  end

endmodule

bind hfh_top hfh_ul_due_assert #(
    .KEY_W(hfh_tx_scheduler_pkg::KEY_W)
) u_ul_due_assert (
    .clk(clk),
    .rst_n(rst_n_sync),
    .regs_ul_clear(regs_ul_clear),
    .tu_hfh_rf_start(tu_hfh_rf_start),
    .tick_q(u_tx_scheduler.tick_q),
    .done_push({
      g_rx_framer[3].u_rx_framer.done_push,
      g_rx_framer[2].u_rx_framer.done_push,
      g_rx_framer[1].u_rx_framer.done_push,
      g_rx_framer[0].u_rx_framer.done_push
    }),
    .beat_close({
      g_rx_framer[3].u_rx_framer.beat_close,
      g_rx_framer[2].u_rx_framer.beat_close,
      g_rx_framer[1].u_rx_framer.beat_close,
      g_rx_framer[0].u_rx_framer.beat_close
    }),
    .done_wr_ptr({
      g_rx_framer[3].u_rx_framer.done_wr_ptr_q,
      g_rx_framer[2].u_rx_framer.done_wr_ptr_q,
      g_rx_framer[1].u_rx_framer.done_wr_ptr_q,
      g_rx_framer[0].u_rx_framer.done_wr_ptr_q
    }),
    .done_pop({
      g_rx_framer[3].u_rx_framer.done_pop,
      g_rx_framer[2].u_rx_framer.done_pop,
      g_rx_framer[1].u_rx_framer.done_pop,
      g_rx_framer[0].u_rx_framer.done_pop
    }),
    .done_rd_ptr({
      g_rx_framer[3].u_rx_framer.done_rd_ptr_q,
      g_rx_framer[2].u_rx_framer.done_rd_ptr_q,
      g_rx_framer[1].u_rx_framer.done_rd_ptr_q,
      g_rx_framer[0].u_rx_framer.done_rd_ptr_q
    }),
    .event_push(u_tx_scheduler.port_valid),
    .port_tick(u_tx_scheduler.port_tick)
);
