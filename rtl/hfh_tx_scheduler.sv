// Uplink transmit scheduler, earliest deadline first over the IQ flows.
module hfh_tx_scheduler
  import hfh_pkg::*;
#(
    parameter int unsigned PICK_FIFO_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input hfh_port_cfg_t    [NUM_PORTS-1:0]                regs_port_cfg,
    input hfh_ul_flow_cfg_t [NUM_FLOWS-1:0]                regs_ul_flow_cfg,
    input logic             [          1:0][NUM_FLOWS-1:0] regs_ul_flow_mapped,
    input hfh_table_sel_t   [NUM_PORTS-1:0]                regs_ul_table_sel,
    input logic                                            regs_ul_stop,
    input logic                                            regs_ul_clear,
    /* verilator lint_off UNUSEDSIGNAL */  // only the cycle within the BF is needed
    input hfh_time_t                                       tim_local_time,
    /* verilator lint_on UNUSEDSIGNAL */

    // FRAMERS
    input logic            [NUM_PORTS-1:0]                  fr_sch_bf_done_valid,
    input hfh_ul_bf_done_t [NUM_PORTS-1:0]                  fr_sch_bf_done,
    input logic            [NUM_PORTS-1:0][UL_RING_MAX-1:0] fr_sch_ring_good,

    // DEMAPPER
    output logic         sch_dm_pick_valid,
    input  logic         dm_sch_pick_ready,
    output hfh_ul_pick_t sch_dm_pick,

    // EVENTS
    output hfh_flow_evt_t sch_regs_evt,
    input  logic          regs_sch_evt_ready
);

  localparam int unsigned KEY_W = 9;
  localparam int unsigned TICK_W = 16;
  localparam int unsigned MAX_N = 16;
  localparam int unsigned OVERWRITE_MARGIN = 4;
  localparam int unsigned OVERWRITE_MARGIN_M1 = 5;
  localparam int unsigned PICK_CNT_W = $clog2(PICK_FIFO_DEPTH + 4) + 1;
  localparam int unsigned BFP_BLOCKS_W = 10;  // up to 681 blocks of 12 samples
  localparam int unsigned BFP_RECIPROCAL = 5462;  // 2^16 / 12, as in bfp_msg_bytes

  typedef struct packed {
    logic                  have;      // first BF of the next message known
    logic                  due;
    logic                  busy;      // picked and not yet advanced
    logic                  rebase;    // port numbering jumped behind a waiting message
    logic [UL_BFCNT_W-1:0] first;
    logic [UL_RING_W-1:0]  slot;
    logic [RFN_LOW_W-1:0]  rfn;
    logic [Z_W-1:0]        z;
    logic [X_W-1:0]        x;
    logic [TICK_W-1:0]     deadline;
    logic [SEQ_W-1:0]      seq;
  } flow_state_t;

  typedef struct packed {
    logic            valid;
    logic            jump;   // Z, X or count does not follow the previous BF
    hfh_ul_bf_done_t done;
  } port_event_t;

  // BF TICKS
  // The tick counts local BF starts, so no deadline passes while local time is unlocked.
  logic [ TICK_W-1:0] tick_q;
  logic [CYCLE_W-1:0] cycle_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q       <= '0;
      cycle_prev_q <= '0;
    end else begin
      cycle_prev_q <= tim_local_time.cycle;
      if ((tim_local_time.cycle == '0) && (cycle_prev_q != '0)) begin
        tick_q <= tick_q + TICK_W'('d1);
      end
    end
  end

  // PORT TRACKING
  port_event_t [NUM_PORTS-1:0]                 port_event;
  logic        [NUM_PORTS-1:0]                 port_have_q;
  logic        [NUM_PORTS-1:0][UL_BFCNT_W-1:0] port_newest_q;
  logic        [NUM_PORTS-1:0][UL_BFCNT_W-1:0] port_newest;
  logic        [NUM_PORTS-1:0][       Z_W-1:0] port_z_q;
  logic        [NUM_PORTS-1:0][       X_W-1:0] port_x_q;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic [X_W-1:0] succ_x;
      logic [Z_W-1:0] succ_z;
      succ_x = port_x_q[p] + X_W'('d1);
      succ_z = port_z_q[p];
      if (port_x_q[p] == X_W'(RING_BFS - 1)) begin
        succ_z = (port_z_q[p] == Z_W'(Z_COUNT - 1)) ? '0 : port_z_q[p] + Z_W'('d1);
      end
      port_event[p].valid = fr_sch_bf_done_valid[p] && regs_port_cfg[p].enable;
      port_event[p].done = fr_sch_bf_done[p];
      port_event[p].jump  = port_have_q[p]
                            && ((fr_sch_bf_done[p].bf_count != port_newest_q[p] + UL_BFCNT_W'('d1))
                                || (fr_sch_bf_done[p].z != succ_z)
                                || (fr_sch_bf_done[p].x != succ_x));
      port_newest[p] = port_event[p].valid ? fr_sch_bf_done[p].bf_count : port_newest_q[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_have_q   <= '0;
      port_newest_q <= '0;
      port_z_q      <= '0;
      port_x_q      <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (regs_ul_clear || !regs_port_cfg[p].enable) begin
          port_have_q[p] <= 1'b0;
        end else if (port_event[p].valid) begin
          port_have_q[p]   <= 1'b1;
          port_newest_q[p] <= fr_sch_bf_done[p].bf_count;
          port_z_q[p]      <= fr_sch_bf_done[p].z;
          port_x_q[p]      <= fr_sch_bf_done[p].x;
        end
      end
    end
  end

  // PICK PIPELINE REGISTERS
  flow_state_t  [   NUM_FLOWS-1:0]                flow_q;
  logic         [   NUM_FLOWS-1:0]                flow_eligible;
  logic         [   NUM_FLOWS-1:0][    KEY_W-1:0] flow_key;
  logic                                           select_valid;
  logic         [      FLOW_W-1:0]                select_flow;
  logic                                           pick_enable;

  // Stage 1, flow state read
  logic                                           s1_valid_q;
  logic         [      FLOW_W-1:0]                s1_flow_q;

  // Stage 2, checks prepared
  logic                                           s2_valid_q;
  logic         [      FLOW_W-1:0]                s2_flow_q;
  flow_state_t                                    s2_state_q;
  logic         [      PORT_W-1:0]                s2_port_q;
  logic         [      NLOG_W-1:0]                s2_nlog_q;
  logic         [     WIDTH_W-1:0]                s2_width_q;
  logic         [   SAMPLES_W-1:0]                s2_samples_q;
  logic                                           s2_compressed_q;
  logic         [     WIDTH_W-1:0]                s2_mantissa_q;
  logic                                           s2_mapped_q;

  // Stage 3, decision
  logic                                           s3_valid_q;
  logic         [      FLOW_W-1:0]                s3_flow_q;
  /* verilator lint_off UNUSEDSIGNAL */  // flags and deadline were used in stage 2
  flow_state_t                                    s3_state_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [      PORT_W-1:0]                s3_port_q;
  logic         [      NLOG_W-1:0]                s3_nlog_q;
  logic                                           s3_mapped_q;
  logic                                           s3_late_q;
  logic         [       MAX_N-1:0][UL_RING_W-1:0] s3_slot_idx_q;
  logic         [  UL_BFCNT_W-1:0]                s3_overwrite_limit_q;
  logic         [            17:0]                s3_bits_q;  // w*k*N, half the container bits
  logic                                           s3_compressed_q;
  logic         [     WIDTH_W-1:0]                s3_width_q;
  logic         [     WIDTH_W-1:0]                s3_mantissa_q;
  logic         [   SAMPLES_W-1:0]                s3_samples_q;
  logic         [BFP_BLOCKS_W-1:0]                s3_blocks_q;
  logic         [             3:0]                s3_rest_q;
  logic         [  UL_BFCNT_W-1:0]                s3_next_first_q;
  logic         [   UL_RING_W-1:0]                s3_next_slot_q;
  logic         [   RFN_LOW_W-1:0]                s3_next_rfn_q;
  logic         [         Z_W-1:0]                s3_next_z_q;
  logic         [         X_W-1:0]                s3_next_x_q;
  logic         [      TICK_W-1:0]                s3_next_deadline_q;
  logic         [       SEQ_W-1:0]                s3_next_seq_q;

  // Decision outputs
  logic                                           resolve_valid;
  logic                                           resolve_sent;
  logic                                           resolve_next_due;
  logic                                           s3_all_good;
  logic                                           s3_overwritten;
  logic                                           s3_pass;
  logic         [  UL_BFCNT_W-1:0]                s3_age;
  logic         [  UL_BFCNT_W-1:0]                s3_next_span;
  logic         [  UL_BFCNT_W-1:0]                s3_due_gap;
  logic                                           s3_enabled;
  hfh_ul_pick_t                                   s3_pick;

  // FLOW STATE
  for (genvar f = 0; f < NUM_FLOWS; f++) begin : g_flow
    localparam logic [FLOW_W-1:0] FLOW_ID = FLOW_W'(f);

    /* verilator lint_off UNUSEDSIGNAL */  // format fields are read at pick time
    hfh_ul_flow_cfg_t                  cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    port_event_t                       event_in;
    flow_state_t                       state_mid;
    flow_state_t                       state_next;
    logic             [       X_W-1:0] n_mask;
    logic                              group_start;
    logic                              group_end;
    logic                              resolve_here;
    logic                              active;
    logic             [UL_BFCNT_W-1:0] span;

    assign cfg = regs_ul_flow_cfg[f];
    assign event_in = port_event[cfg.port];
    assign n_mask = ~(X_W'('1) << cfg.n_log2);
    assign group_start = (event_in.done.x & n_mask) == '0;
    assign group_end = (event_in.done.x & n_mask) == n_mask;
    assign resolve_here = resolve_valid && (s3_flow_q == FLOW_ID);
    assign active = cfg.enable && regs_port_cfg[cfg.port].enable && !regs_ul_clear;

    always_comb begin
      state_mid = flow_q[f];

      // Picked message leaves, the next one follows N BFs later
      if (resolve_here) begin
        state_mid.busy     = 1'b0;
        state_mid.seq      = resolve_sent ? s3_next_seq_q : flow_q[f].seq;
        state_mid.first    = s3_next_first_q;
        state_mid.slot     = s3_next_slot_q;
        state_mid.rfn      = s3_next_rfn_q;
        state_mid.z        = s3_next_z_q;
        state_mid.x        = s3_next_x_q;
        state_mid.deadline = s3_next_deadline_q;
        state_mid.have     = !flow_q[f].rebase && !(event_in.valid && event_in.jump);
        state_mid.due      = state_mid.have && resolve_next_due;
        state_mid.rebase   = 1'b0;
      end

      // BF done on the flow's port
      state_next = state_mid;
      span = (UL_BFCNT_W'('d1) << cfg.n_log2) - UL_BFCNT_W'('d1);
      if (event_in.valid && !state_mid.due && !state_mid.busy) begin
        if (group_start) begin
          state_next.have  = 1'b1;
          state_next.first = event_in.done.bf_count;
          state_next.slot  = event_in.done.ring_idx;
          state_next.rfn   = event_in.done.rfn;
          state_next.z     = event_in.done.z;
          state_next.x     = event_in.done.x;
        end else if (event_in.jump) begin
          state_next.have = 1'b0;
        end
        if (group_end && state_next.have
            && (event_in.done.bf_count - state_next.first == span)) begin
          state_next.due      = 1'b1;
          state_next.deadline = tick_q + TICK_W'(cfg.budget);
        end
      end else if (event_in.valid && event_in.jump) begin
        state_next.rebase = 1'b1;
      end

      if (select_valid && (select_flow == FLOW_ID)) begin
        state_next.busy = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flow_q[f] <= '0;
      end else if (!active) begin
        flow_q[f] <= '0;
      end else begin
        flow_q[f] <= state_next;
      end
    end

    assign flow_eligible[f] = active && flow_q[f].due && !flow_q[f].busy;

    // Nine bits order the deadlines that lie within 256 BFs of now. A message overdue by more
    // sorts late, but by then its BFs have been overwritten and it will be dropped anyway.
    assign flow_key[f] = (flow_q[f].deadline[KEY_W-1:0] - tick_q[KEY_W-1:0])
                         ^ {1'b1, {(KEY_W - 1) {1'b0}}};
  end

  // SELECTION
  logic [PICK_CNT_W-1:0] pick_fifo_count;
  logic [PICK_CNT_W-1:0] pick_inflight;
  logic                  pick_pop;

  // Every pick in the pipeline holds a place in the queue. A pick also needs
  // room in the counter queue, because a drop or a deadline miss can follow
  // every pick and the counters take one event per cycle for all sources.
  assign pick_inflight = PICK_CNT_W'(s1_valid_q) + PICK_CNT_W'(s2_valid_q)
                         + PICK_CNT_W'(s3_valid_q);
  assign pick_enable = !regs_ul_stop && !regs_ul_clear && regs_sch_evt_ready
                       && ((pick_fifo_count - PICK_CNT_W'(pick_pop) + pick_inflight)
                           < PICK_CNT_W'(PICK_FIFO_DEPTH));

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_flow_q  <= '0;
    end else begin
      s1_valid_q <= select_valid;
      if (select_valid) begin
        s1_flow_q <= select_flow;
      end
    end
  end

  // STAGE 2
  /* verilator lint_off UNUSEDSIGNAL */  // enable and budget are used elsewhere
  hfh_ul_flow_cfg_t                 s1_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  hfh_table_sel_t                   s1_sel;
  logic             [RFN_LOW_W-1:0] s1_rfn_diff;
  logic                             s1_copy;

  assign s1_cfg = regs_ul_flow_cfg[s1_flow_q];
  assign s1_sel = regs_ul_table_sel[s1_cfg.port];
  assign s1_rfn_diff = flow_q[s1_flow_q].rfn - s1_sel.flip_rfn;

  // The previous copy still applies to a message that starts before the flip frame
  assign s1_copy = (s1_sel.pending && s1_rfn_diff[RFN_LOW_W-1]) ? !s1_sel.active : s1_sel.active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !regs_ul_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_flow_q    <= s1_flow_q;
      s2_state_q   <= flow_q[s1_flow_q];
      s2_port_q    <= s1_cfg.port;
      s2_nlog_q    <= s1_cfg.n_log2;
      s2_width_q   <= s1_cfg.width;
      s2_samples_q <= s1_cfg.samples;
      s2_compressed_q <= s1_cfg.compressed;
      s2_mantissa_q <= s1_cfg.mantissa;
      s2_mapped_q  <= regs_ul_flow_mapped[s1_copy][s1_flow_q];
    end
  end

  // STAGE 3
  logic [     UL_RING_W-1:0] s2_ring_bfs;
  logic                      s2_mult_one;
  logic [    UL_BFCNT_W-1:0] s2_n;
  logic [        TICK_W-1:0] s2_late_by;
  logic [             X_W:0] s2_x_sum;
  logic                      s2_hf_wrap;
  logic [       UL_RING_W:0] s2_slot_sum;
  logic [ MSG_SAMPLES_W-1:0] s2_nk;
  logic [MSG_SAMPLES_W+12:0] s2_nk_scaled;
  logic [  BFP_BLOCKS_W-1:0] s2_blocks;
  logic [ MSG_SAMPLES_W-1:0] s2_block_samples;

  assign s2_ring_bfs = regs_port_cfg[s2_port_q].ul_ring_bfs;

  // The framer pads the last row of a BF, and at m = 1 that row reaches three slots ahead. One
  // more BF of margin keeps a BF written before the demapper protects this message off its slot.
  assign s2_mult_one = (option_mult(regs_port_cfg[s2_port_q].option) == MULT_W'('d1));
  assign s2_n = UL_BFCNT_W'('d1) << s2_nlog_q;
  assign s2_late_by = tick_q - s2_state_q.deadline;
  assign s2_x_sum = {1'b0, s2_state_q.x} + (X_W + 1)'(s2_n);
  assign s2_hf_wrap = s2_x_sum[X_W];
  assign s2_slot_sum = {1'b0, s2_state_q.slot} + (UL_RING_W + 1)'(s2_n);

  // Compressed size, split over two stages
  assign s2_nk = MSG_SAMPLES_W'(s2_samples_q) << s2_nlog_q;
  assign s2_nk_scaled = (MSG_SAMPLES_W + 13)'(s2_nk) * (MSG_SAMPLES_W + 13)'(BFP_RECIPROCAL);
  assign s2_blocks = BFP_BLOCKS_W'(s2_nk_scaled >> 16);
  assign s2_block_samples = (MSG_SAMPLES_W'(s2_blocks) << 3) + (MSG_SAMPLES_W'(s2_blocks) << 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !regs_ul_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_flow_q <= s2_flow_q;
      s3_state_q <= s2_state_q;
      s3_port_q <= s2_port_q;
      s3_nlog_q <= s2_nlog_q;
      s3_mapped_q <= s2_mapped_q;
      s3_late_q <= (s2_late_by != '0) && !s2_late_by[TICK_W-1];
      s3_overwrite_limit_q <= UL_BFCNT_W'(s2_ring_bfs)
                              - (s2_mult_one ? UL_BFCNT_W'(OVERWRITE_MARGIN_M1)
                                             : UL_BFCNT_W'(OVERWRITE_MARGIN));
      s3_bits_q <= (18'(s2_width_q) * 18'(s2_samples_q)) << s2_nlog_q;
      s3_compressed_q <= s2_compressed_q;
      s3_width_q <= s2_width_q;
      s3_mantissa_q <= s2_mantissa_q;
      s3_samples_q <= s2_samples_q;
      s3_blocks_q <= s2_blocks;
      s3_rest_q <= 4'(s2_nk - s2_block_samples);
      s3_next_first_q <= s2_state_q.first + s2_n;
      s3_next_slot_q       <= (s2_slot_sum >= (UL_RING_W + 1)'(s2_ring_bfs))
                              ? UL_RING_W'(s2_slot_sum - (UL_RING_W + 1)'(s2_ring_bfs))
                              : UL_RING_W'(s2_slot_sum);
      s3_next_x_q <= s2_x_sum[X_W-1:0];
      s3_next_z_q          <= !s2_hf_wrap ? s2_state_q.z
                              : ((s2_state_q.z == Z_W'(Z_COUNT - 1)) ? '0
                                                                      : s2_state_q.z + Z_W'('d1));
      s3_next_rfn_q        <= (s2_hf_wrap && (s2_state_q.z == Z_W'(Z_COUNT - 1)))
                              ? s2_state_q.rfn + RFN_LOW_W'('d1) : s2_state_q.rfn;
      s3_next_deadline_q <= s2_state_q.deadline + s2_n;
      s3_next_seq_q <= s2_state_q.seq + SEQ_W'('d1);
      for (int unsigned i = 0; i < MAX_N; i++) begin
        logic [UL_RING_W:0] sum;
        sum = {1'b0, s2_state_q.slot} + (UL_RING_W + 1)'(i);
        s3_slot_idx_q[i] <= (sum >= (UL_RING_W + 1)'(s2_ring_bfs))
                            ? UL_RING_W'(sum - (UL_RING_W + 1)'(s2_ring_bfs)) : UL_RING_W'(sum);
      end
    end
  end

  // DECISION
  logic [UL_RING_MAX-1:0] s3_ring_good;

  assign s3_ring_good = fr_sch_ring_good[s3_port_q];

  // A flow disabled while its pick is in flight loses the pick
  assign s3_enabled   = regs_ul_flow_cfg[s3_flow_q].enable && regs_port_cfg[s3_port_q].enable;

  always_comb begin
    s3_all_good = 1'b1;
    for (int unsigned i = 0; i < MAX_N; i++) begin
      if ((i < (1 << s3_nlog_q)) && !s3_ring_good[s3_slot_idx_q[i]]) begin
        s3_all_good = 1'b0;
      end
    end
  end

  assign s3_age = port_newest[s3_port_q] - s3_state_q.first;
  assign s3_overwritten = (s3_age > s3_overwrite_limit_q);
  assign s3_pass = s3_all_good && !s3_overwritten && s3_mapped_q;

  // The next message is complete once the port has reached its last BF, 2N-1 past this one
  assign s3_next_span = (UL_BFCNT_W'('d2) << s3_nlog_q) - UL_BFCNT_W'('d1);
  assign s3_due_gap = s3_age - s3_next_span;
  assign resolve_valid = s3_valid_q && !regs_ul_clear && s3_enabled;
  assign resolve_sent = s3_pass;
  assign resolve_next_due = !s3_due_gap[UL_BFCNT_W-1];

  logic [MSG_BYTE_W-1:0] s3_block_bytes;
  logic [MSG_BYTE_W-1:0] s3_rest_bits;
  logic [MSG_BYTE_W-1:0] s3_rest_bytes;
  logic [MSG_BYTE_W-1:0] s3_wire_bytes;

  // Data bytes on the wire
  assign s3_block_bytes = MSG_BYTE_W'(1) + MSG_BYTE_W'(3) * MSG_BYTE_W'(s3_mantissa_q);
  assign s3_rest_bits = MSG_BYTE_W'(2) * MSG_BYTE_W'(s3_rest_q) * MSG_BYTE_W'(s3_mantissa_q);
  assign s3_rest_bytes = (s3_rest_q != '0) ? MSG_BYTE_W'(1) + ((s3_rest_bits + MSG_BYTE_W'(7)) >> 3)
                                           : '0;
  assign s3_wire_bytes = s3_compressed_q
                         ? MSG_BYTE_W'(s3_blocks_q) * s3_block_bytes + s3_rest_bytes
                         : MSG_BYTE_W'((s3_bits_q + 18'd3) >> 2);

  always_comb begin
    s3_pick            = '0;
    s3_pick.flow       = s3_flow_q;
    s3_pick.cw         = 1'b0;
    s3_pick.port       = s3_port_q;
    s3_pick.ring_idx   = s3_state_q.slot;
    s3_pick.bf_count   = s3_state_q.first;
    s3_pick.seq        = s3_state_q.seq;
    s3_pick.rfn        = s3_state_q.rfn;
    s3_pick.z          = s3_state_q.z;
    s3_pick.x          = s3_state_q.x;
    s3_pick.data_bytes = s3_wire_bytes;
    s3_pick.compressed = s3_compressed_q;
    s3_pick.width      = s3_width_q;
    s3_pick.mantissa   = s3_mantissa_q;
    s3_pick.samples    = s3_samples_q;
    s3_pick.n_log2     = s3_nlog_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_regs_evt <= '0;
    end else begin
      sch_regs_evt.valid <= resolve_valid && (!s3_pass || s3_late_q);
      sch_regs_evt.id    <= s3_pass ? CNT_UL_DEADLINE : CNT_UL_DROPPED;
      sch_regs_evt.flow  <= s3_flow_q;
    end
  end

  // PICK QUEUE
  localparam int unsigned PICK_PTR_W = $clog2(PICK_FIFO_DEPTH);

  hfh_ul_pick_t                  pick_fifo_q   [PICK_FIFO_DEPTH];
  logic         [PICK_PTR_W-1:0] pick_wr_ptr_q;
  logic         [PICK_PTR_W-1:0] pick_rd_ptr_q;
  logic                          pick_push;

  assign pick_push = resolve_valid && s3_pass;
  assign pick_pop  = sch_dm_pick_valid && dm_sch_pick_ready;

  always_ff @(posedge clk) begin
    if (pick_push) begin
      pick_fifo_q[pick_wr_ptr_q] <= s3_pick;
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

endmodule
