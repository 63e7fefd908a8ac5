// Pick pipeline of the uplink scheduler, from the head read to the decision on each pick.
module hfh_tx_scheduler_pick
  import hfh_pkg::*;
  import hfh_tx_scheduler_pkg::*;
#(
    parameter int unsigned PICK_FIFO_DEPTH = 4,
    parameter int unsigned FLOWS = NUM_FLOWS,
    localparam int unsigned PICK_CNT_W = $clog2(PICK_FIFO_DEPTH + 4) + 1
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input hfh_port_cfg_t    [NUM_PORTS-1:0] regs_port_cfg,
    input hfh_ul_flow_ctl_t [    FLOWS-1:0] regs_ul_flow_ctl,
    input hfh_table_sel_t   [NUM_PORTS-1:0] regs_ul_table_sel,
    input logic                             regs_ul_clear,
    input logic             [UL_TICK_W-1:0] tick_q,

    // FORMAT AND OFFSET READS
    /* verilator lint_off UNUSEDSIGNAL */  // the walker reads the budget
    input  hfh_ul_flow_fmt_t                 regs_sch_ul_fmt,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             sch_regs_ul_offset_req,
    output logic                             sch_regs_ul_offset_copy,
    output logic                [FLOW_W-1:0] sch_regs_ul_offset_flow,
    input  hfh_ul_flow_offset_t              regs_sch_ul_offset,

    // FRAMERS
    input logic [NUM_PORTS-1:0][UL_RING_MAX-1:0] fr_sch_ring_good,
    input logic [NUM_PORTS-1:0][ UL_BFCNT_W-1:0] fr_sch_next_count,

    // PORT AND FLOW STATE
    input logic    [NUM_PORTS-1:0][UL_BFCNT_W-1:0] port_newest,
    input logic    [NUM_PORTS-1:0]                 port_valid,
    input logic    [NUM_PORTS-1:0][     GEN_W-1:0] port_gen_q,
    input logic    [NUM_PORTS-1:0]                 break_write,
    input logic    [NUM_PORTS-1:0][     GEN_W-1:0] port_gen,
    input bf_pos_t [NUM_PORTS-1:0]                 port_pos,
    input logic    [NUM_PORTS-1:0][     KEY_W-1:0] port_tick,  // due tick of the port's BF done
    input logic    [    FLOWS-1:0]                 flow_mailbox_q,
    input logic    [    FLOWS-1:0]                 flow_started_q,
    input logic    [    FLOWS-1:0][     KEY_W-1:0] flow_deadline_q,
    input logic    [    FLOWS-1:0][     GEN_W-1:0] flow_gen_q,

    // HEADS PLACED BY THE WALKER
    input logic                 walk_install,
    input logic    [FLOW_W-1:0] walk_flow,
    input bf_pos_t              walk_head,

    // SELECTION
    input  logic                  select_valid,
    input  logic [    FLOW_W-1:0] select_flow,
    input  logic                  select_stale,  // picked while the queue had no room
    output logic                  s1_valid_q,
    output logic                  s2_valid_q,
    output logic                  s3_valid_q,
    output logic [PICK_CNT_W-1:0] pick_inflight, // picks in the stages that can be sent

    // RESOLVE
    output logic                       resolve_valid,
    output logic                       resolve_sent,
    output logic                       resolve_next_due,
    output logic                       resolve_next_stale,
    output logic          [FLOW_W-1:0] s3_flow_q,
    output logic          [ KEY_W-1:0] resolve_next_deadline,
    output logic          [ GEN_W-1:0] s3_next_gen_q,
    output logic          [ END_W-1:0] s3_next_end_q,
    output hfh_ul_pick_t               s3_pick,
    output hfh_flow_evt_t              sch_regs_evt
);

  localparam int unsigned BFP_BLOCKS_W = 10;  // up to 681 blocks of 12 samples
  localparam int unsigned BFP_RECIPROCAL = 5462;  // 2^16 / 12, as in bfp_msg_bytes

  logic [KEY_W-1:0] tick_key;

  assign tick_key = tick_q[KEY_W-1:0];

  // Stage 1, head read
  logic s1_stale_q;  // picked while the queue had no room, so it cannot be sent
  logic [FLOW_W-1:0] s1_flow_q;

  // Stage 2, next head prepared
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
  logic [BUDGET_W-1:0] s2_budget_q;
  logic [GEN_W-1:0] s2_gen_q;
  logic [GEN_W-1:0] s2_port_gen_q;
  logic [ENTRY_W-1:0] head_rd_data;
  logic [HEAD_W-1:0] mailbox_rd_data;
  logic [NUM_PORTS-1:0][HEAD_W-1:0] break_rd_data;

  // Stage 3, decision
  logic s3_stale_q;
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
  logic s3_next_cut_q;  // a later break is known, so the next head may already be cut
  logic [KEY_W-1:0] s3_next_deadline_q;  // chained from this head's deadline
  logic [UL_RING_W-1:0] s3_next_end_slot_q;
  logic s3_next_end_write_q;  // the next head's last BF was done in the cycle of the read
  logic [KEY_W-1:0] s3_next_end_tick_q;
  logic [BUDGET_W-1:0] s3_budget_q;

  // Decision outputs
  logic resolve_decided;
  logic s3_all_good;
  logic s3_overwritten;
  logic s3_pass;
  logic [UL_BFCNT_W-1:0] s3_age;  // from the next BF the framer begins
  logic [UL_BFCNT_W-1:0] s3_next_age;
  logic s3_next_complete;
  logic [KEY_W-1:0] s3_next_tick;
  logic s3_enabled;
  head_entry_t s3_entry;

  // PICKS IN FLIGHT
  // Every pick in the pipeline that can be sent holds a place in the queue
  assign pick_inflight = PICK_CNT_W'(s1_valid_q && !s1_stale_q)
                         + PICK_CNT_W'(s2_valid_q && !s2_stale_q)
                         + PICK_CNT_W'(s3_valid_q && !s3_stale_q);

  // STAGE 1
  // The format read is requested with the selection and arrives with the head
  /* verilator lint_off UNUSEDSIGNAL */  // enable matters elsewhere
  hfh_ul_flow_ctl_t s1_ctl;
  hfh_ul_flow_fmt_t s1_fmt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s1_ctl = regs_ul_flow_ctl[s1_flow_q];
  assign s1_fmt = regs_sch_ul_fmt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_stale_q <= 1'b0;
      s1_flow_q  <= '0;
    end else begin
      s1_valid_q <= select_valid;
      if (select_valid) begin
        s1_stale_q <= select_stale;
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
    hfh_ram_1r1w #(
        .WIDTH(HEAD_W),
        .DEPTH(BREAK_DEPTH),
        .MACRO(1'b1)
    ) u_break_ram (
        .clk    (clk),
        .rd_req (s1_valid_q),
        .rd_addr(break_rd_addr),
        .rd_data(break_rd_data[p]),
        .wr_req (break_write[p]),
        .wr_addr(BREAK_ADDR_W'(port_gen[p])),
        .wr_data(port_pos[p])
    );
  end

  // BF DONE TICKS
  // Due tick of each ring BF, written in the cycle that the walker's event takes it.
  // Each port needs its own RAM, because the four ports can finish a BF in the same cycle.
  // Whole ticks are kept, because the tick stands still until local time locks and can come up
  // to a BF late at a resync, so the previous deadline plus N does not narrow it to a few values.
  logic [NUM_PORTS-1:0][KEY_W-1:0] done_tick_rd_data;
  logic [UL_RING_W-1:0] s2_next_end_slot;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_done_tick
    hfh_ram_1r1w #(
        .WIDTH(KEY_W),
        .DEPTH(UL_RING_MAX),
        .MACRO(1'b1)
    ) u_done_tick_ram (
        .clk    (clk),
        .rd_req (s2_valid_q && (s2_port_q == PORT_W'(unsigned'(p)))),
        .rd_addr(s2_next_end_slot),
        .rd_data(done_tick_rd_data[p]),
        .wr_req (port_valid[p]),
        .wr_addr(port_pos[p].slot),
        .wr_data(port_tick[p])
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
      s2_budget_q     <= s1_fmt.budget;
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
  logic           [       UL_RING_W:0] s2_next_end_sum;
  logic                                s2_next_end_write;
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

  // Ring slot of the next head's last BF, also the address of its done tick
  assign s2_next_end_sum = {1'b0, s2_next.slot} + (UL_RING_W + 1)'(s2_n - UL_BFCNT_W'('d1));
  assign s2_next_end_slot = (s2_next_end_sum >= (UL_RING_W + 1)'(s2_ring_bfs))
                            ? UL_RING_W'(s2_next_end_sum - (UL_RING_W + 1)'(s2_ring_bfs))
                            : UL_RING_W'(s2_next_end_sum);

  // A done tick written in the cycle of the read is not in the read data
  assign s2_next_end_write = port_valid[s2_port_q]
                             && (port_pos[s2_port_q].slot == s2_next_end_slot);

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
      s3_next_end_slot_q <= s2_next_end_slot;
      s3_next_end_write_q <= s2_next_end_write;
      s3_next_end_tick_q <= port_tick[s2_port_q];
      s3_budget_q <= s2_budget_q;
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
  assign s3_next_complete = !s3_next_age[UL_BFCNT_W-1] && (s3_next_age >= s3_n - UL_BFCNT_W'('d1));
  assign resolve_valid = s3_valid_q && !regs_ul_clear && s3_enabled;
  assign resolve_decided = resolve_valid && !s3_skip_q;
  assign resolve_sent = resolve_decided && s3_pass;
  // A next head with a later break already known is due at once, even if its last BF never
  // came. The walker has passed the events of that break, so the next pick must look at it.
  assign resolve_next_due = s3_next_cut_q || s3_next_complete;

  // A complete next head takes the tick of its own last BF, like a head that the walker makes
  // due. The previous deadline plus N can lie a BF early, because the beats of a BF may come
  // anywhere in its 87 cycles and so ticks and BF counts need not step together.
  always_comb begin
    if (port_valid[s3_port_q] && (port_pos[s3_port_q].slot == s3_next_end_slot_q)) begin
      s3_next_tick = port_tick[s3_port_q];
    end else if (s3_next_end_write_q) begin
      s3_next_tick = s3_next_end_tick_q;
    end else begin
      s3_next_tick = done_tick_rd_data[s3_port_q];
    end
  end
  assign resolve_next_deadline = s3_next_complete ? s3_next_tick + KEY_W'(s3_budget_q)
                                                  : s3_next_deadline_q;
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

endmodule
