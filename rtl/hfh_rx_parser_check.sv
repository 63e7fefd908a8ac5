// Per-message checks of the downlink receive parser, in the order that decides the outcome.
module hfh_rx_parser_check
  import hfh_pkg::*;
  import hfh_rx_parser_pkg::*;
#(
    parameter bit CW_TUNNEL = 1'b0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             regs_dl_clear,
    // verilator lint_off UNUSEDSIGNAL
    // Only the revision and the message types are used here
    input hfh_eth_cfg_t                     regs_eth_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input hfh_dl_flow_ctl_t [NUM_FLOWS-1:0] regs_dl_flow_ctl,
    // verilator lint_off UNUSEDSIGNAL
    // Only the BF start is used here
    input hfh_port_time_t   [NUM_PORTS-1:0] tim_tx_port_time,
    // verilator lint_on UNUSEDSIGNAL
    input hfh_bf_pos_t      [NUM_PORTS-1:0] pl_rp_play_pos,
    input hfh_bf_pos_t      [NUM_PORTS-1:0] pb_rp_swept_pos,
    input logic             [NUM_PORTS-1:0] pb_rp_port_restart,
    input logic             [NUM_FLOWS-1:0] pb_rp_flow_busy,

    output logic                          rp_regs_check_fmt_req,
    output logic             [FLOW_W-1:0] rp_regs_check_fmt_flow,
    // verilator lint_off UNUSEDSIGNAL
    // The ring map and the window are read elsewhere
    input  hfh_dl_flow_fmt_t              regs_rp_check_fmt,
    // verilator lint_on UNUSEDSIGNAL

    input  logic         wk_ck_valid,
    output logic         ck_wk_ready,
    input  hfh_rp_desc_t wk_ck_desc,

    input  logic                         cm_ck_frame_done,
    input  logic                         cm_ck_clear_valid,
    input  hfh_rp_tag_t                  cm_ck_clear_index,
    input  logic        [  LIST_IDX_W:0] cm_ck_release,
    output logic        [LIST_DEPTH-1:0] ck_cm_discard,
    output logic                         ck_cm_disable_valid,
    output logic        [    FLOW_W-1:0] ck_cm_disable_flow,
    output logic        [  LIST_IDX_W:0] ck_cm_entry_next,

    output logic                  rp_pb_vq_valid,
    input  logic                  pb_rp_vq_ready,
    output logic [    FLOW_W-1:0] rp_pb_vq_flow,
    output logic [MSG_SLOT_W-1:0] rp_pb_vq_slot,
    input  logic                  pb_rp_vq_rsp_valid,
    input  logic                  pb_rp_vq_rsp_set,

    output logic        ck_wr_valid,
    input  logic        wr_ck_ready,
    output hfh_rp_msg_t ck_wr_msg
);

  localparam int unsigned PEND_DEPTH = 8;
  localparam int unsigned PEND_W = 3;
  localparam int unsigned FRAME_CNT_W = 4;
  localparam int signed RF_SPAN = BF_PER_RF * 256;  // BFs in 256 radio frames
  localparam int signed HF_SPAN = Z_COUNT * 256;  // hyperframes in 256 radio frames
  localparam int unsigned DIST_W = 26;
  localparam int unsigned HF_DIST_W = 18;
  localparam logic signed [DIST_W-1:0] BFS_PER_RF = DIST_W'(BF_PER_RF);
  localparam logic signed [DIST_W-1:0] BFS_PER_HF = DIST_W'(RING_BFS);
  localparam logic signed [DIST_W-1:0] HALF_RF_SPAN = DIST_W'(RF_SPAN / 2);
  localparam logic signed [HF_DIST_W-1:0] HFS_PER_RF = HF_DIST_W'(Z_COUNT);
  localparam logic signed [HF_DIST_W-1:0] FULL_HF_SPAN = HF_DIST_W'(HF_SPAN);
  localparam logic signed [HF_DIST_W-1:0] HALF_HF_SPAN = HF_DIST_W'(HF_SPAN / 2);
  localparam logic [SAMPLES_W+19:0] TWELFTH = 43_691;  // 2^19 / 12, rounded up
  localparam logic [SAMPLES_W+3:0] BLOCK_SAMPLES = 12;

  // INPUT QUEUE
  hfh_rp_desc_t in_mem[2];
  logic in_wr;
  logic in_rd;
  logic [1:0] in_count;
  hfh_rp_desc_t in_head;
  logic advance;
  logic advance_front;  // stages 1 to 4, held while a message waits on the last frame
  logic s4_wait;
  logic take;
  logic frame_open;  // messages of a frame have entered the pipeline
  logic [FRAME_CNT_W-1:0] frames_in_flight;  // ends of frame taken and not yet decided

  assign ck_wk_ready = (in_count != 2'd2);
  assign in_head = in_mem[in_rd];

  // The first message of a ninth frame waits, as the end queue holds eight
  assign take = advance_front && (in_count != 2'd0)
                && (frame_open || (frames_in_flight < FRAME_CNT_W'(FRAMES_IN_FLIGHT)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr            <= 1'b0;
      in_rd            <= 1'b0;
      in_count         <= '0;
      frame_open       <= 1'b0;
      frames_in_flight <= '0;
    end else if (regs_dl_clear) begin
      in_wr            <= 1'b0;
      in_rd            <= 1'b0;
      in_count         <= '0;
      frame_open       <= 1'b0;
      frames_in_flight <= '0;
    end else begin
      if (wk_ck_valid && ck_wk_ready) begin
        in_wr <= !in_wr;
      end
      if (take) begin
        in_rd <= !in_rd;
      end
      in_count <= in_count + 2'(wk_ck_valid && ck_wk_ready) - 2'(take);
      if (take) begin
        frame_open <= !in_head.end_marker;
      end
      frames_in_flight <= frames_in_flight + FRAME_CNT_W'(take && in_head.end_marker)
                          - FRAME_CNT_W'(cm_ck_frame_done);
    end
  end

  always_ff @(posedge clk) begin
    if (wk_ck_valid && ck_wk_ready) begin
      in_mem[in_wr] <= wk_ck_desc;
    end
  end

  // STAGE 1: DESCRIPTOR
  logic s1_valid;
  hfh_rp_desc_t s1;

  // STAGE 2: FLOW LOOKUP AND FIELD CHECKS
  logic s2_valid;
  hfh_rp_desc_t s2;
  struct packed {
    logic                  compressed;
    logic [PORT_W-1:0]     port;
    logic [WIDTH_W-1:0]    mantissa;
    logic [NLOG_W-1:0]     n_log2;
    logic [MSG_BYTE_W-1:0] slot_bytes;
  } s2_cfg;
  logic s2_revision_bad;
  logic s2_tunnel;
  logic s2_unknown;
  logic s2_field_bad;
  logic [MSG_SLOT_W-1:0] s2_slot;
  logic [MSG_SLOT_W-1:0] s2_swept_slot;
  logic [WIDTH_W+SAMPLES_W-1:0] s2_width_samples;
  logic [SAMPLES_W+3:0] s2_samples_total;
  logic signed [8:0] s2_play_rfn_diff;
  logic signed [9:0] s2_play_z_diff;
  logic signed [9:0] s2_play_x_diff;
  logic signed [8:0] s2_swept_rfn_diff;
  logic signed [9:0] s2_swept_z_diff;
  logic s2_unnumbered;

  typedef struct packed {
    logic                  enable;
    logic [PORT_W-1:0]     port;
    logic [WIDTH_W-1:0]    width;
    logic [SAMPLES_W-1:0]  samples;
    logic [NLOG_W-1:0]     n_log2;
    logic                  compressed;
    logic [WIDTH_W-1:0]    mantissa;
    logic [MSG_BYTE_W-1:0] slot_bytes;
  } check_cfg_t;

  check_cfg_t cfg1;
  hfh_bf_pos_t play1;
  logic numbering1;
  hfh_bf_pos_t swept1;
  logic [FLOW_W-1:0] flow1;
  logic [4:0] n1;
  logic [WIDTH_W-1:0] format_width1;  // w, or M when compressed

  // PORT NUMBERING
  // No BF of a port has a number until the port's numbering starts its first
  // BF, so until then every message of its flows is late. The playout moves the
  // play position of a port that is on at that same start, and both are taken
  // here in the same cycle. A downlink reset keeps the flag, as it keeps the
  // numbering.
  logic [NUM_PORTS-1:0] numbering_q;  // the port's numbering has started a BF since reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      numbering_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (tim_tx_port_time[port].bf_start) begin
          numbering_q[port] <= 1'b1;
        end
      end
    end
  end

  // FORMAT READ
  // The format of the flow in stage 1 is read in every cycle, for the descriptor
  // entering the stage or for the one held there, because the file returns its
  // data for one cycle only.
  assign flow1 = s1.header.flow_byte[FLOW_W-1:0];
  assign rp_regs_check_fmt_req = advance_front ? (in_count != 2'd0) : s1_valid;
  assign rp_regs_check_fmt_flow = advance_front ? in_head.header.flow_byte[FLOW_W-1:0] : flow1;

  always_comb begin
    cfg1 = '{
        enable: regs_dl_flow_ctl[flow1].enable,
        port: regs_dl_flow_ctl[flow1].port,
        width: regs_rp_check_fmt.width,
        samples: regs_rp_check_fmt.samples,
        n_log2: regs_dl_flow_ctl[flow1].n_log2,
        compressed: regs_rp_check_fmt.compressed,
        mantissa: regs_rp_check_fmt.mantissa,
        slot_bytes: regs_rp_check_fmt.slot_bytes
    };
  end

  assign play1 = pl_rp_play_pos[cfg1.port];
  assign numbering1 = numbering_q[cfg1.port];
  assign swept1 = pb_rp_swept_pos[cfg1.port];
  assign n1 = 5'd1 << cfg1.n_log2;
  assign format_width1 = cfg1.compressed ? cfg1.mantissa : cfg1.width;

  // Samples over 12 by a reciprocal, exact below 8,192 samples
  logic [ SAMPLES_W+3:0] blocks2;
  logic [SAMPLES_W+19:0] blocks_product2;

  assign blocks_product2 = (SAMPLES_W + 20)'(s2_samples_total) * TWELFTH;
  assign blocks2 = (SAMPLES_W + 4)'(blocks_product2 >> 19);

  // STAGE 3: PRODUCTS
  logic s3_valid;
  hfh_rp_desc_t s3;
  logic s3_compressed;
  logic [PORT_W-1:0] s3_port;
  logic [WIDTH_W-1:0] s3_mantissa;
  logic s3_revision_bad;
  logic s3_tunnel;
  logic s3_unknown;
  logic s3_field_bad;
  logic [MSG_SLOT_W-1:0] s3_slot;
  logic [19:0] s3_plain_bytes;
  logic [SAMPLES_W+3:0] s3_blocks;
  logic [3:0] s3_block_rest;
  logic [RING_BYTE_W-1:0] s3_ring_byte;
  logic [RING_BYTE_W-9:0] s3_swept_page;
  logic signed [DIST_W-1:0] s3_play_dist;
  logic signed [HF_DIST_W-1:0] s3_swept_hf_dist;
  logic s3_unnumbered;

  // STAGE 4: LIMITS
  logic s4_valid;
  hfh_rp_desc_t s4;
  logic s4_compressed;
  logic [PORT_W-1:0] s4_port;
  logic s4_revision_bad;
  logic s4_tunnel;
  logic s4_unknown;
  logic s4_field_bad;
  logic [MSG_SLOT_W-1:0] s4_slot;
  logic [19:0] s4_plain_bytes;
  logic [19:0] s4_packed_bytes;
  logic [RING_BYTE_W-1:0] s4_ring_byte;
  logic [RING_BYTE_W:0] s4_ring_end;
  logic [RING_BYTE_W-1:0] s4_swept_page_start;
  logic s4_late;
  logic signed [HF_DIST_W-1:0] s4_hf_ahead;

  // Stage 4 to 5 outcome
  logic [19:0] expected4;
  logic size_bad4;
  logic early4;
  hfh_rp_status_e status4;
  logic [MSG_BYTE_W-1:0] data_bytes4;
  hfh_rp_cw_fields_t tunnel_fields4;
  logic [MSG_BYTE_W-1:0] message_bytes4;
  logic [RING_BYTE_W-1:0] ring_byte4;

  // STAGE 5: OUTCOME
  logic s5_valid;
  hfh_rp_msg_t s5;
  logic s5_query;
  logic s5_go;

  // DUPLICATE FILTER
  // Indexed by commit list entry. The flow is kept for every listed message, so
  // that a flow disable can mark all of them, and the valid bit only for one that
  // passed checks 1 to 4.
  logic [LIST_DEPTH-1:0] cam_valid;
  logic [LIST_DEPTH-1:0] cam_current;  // entry of the frame now at check 4
  logic [LIST_DEPTH-1:0][FLOW_W-1:0] cam_flow;
  logic [LIST_DEPTH-1:0][MSG_SLOT_W-1:0] cam_slot;
  logic hit_current;
  logic hit_earlier;
  logic [LIST_IDX_W:0] entry_wr;  // next entry to hand out, with a wrap bit
  logic [LIST_IDX_W:0] entries_used;
  hfh_rp_tag_t entry_last;  // last entry handed out
  logic [MSG_CNT_W-1:0] frame_listed;  // messages of the frame at check 4 listed so far
  logic s4_full;
  logic s4_hold;

  // FLOW DISABLE AND PORT RESTART
  // Entries of a flow disabled while they are in flight are marked and never
  // counted or committed. The register block disables one flow per write, so one
  // flow number is compared against every entry. A restart of a port (a
  // renumbering, or the port switched off or on) marks the messages of its flows
  // in stages 2 to 4 here, and the commit list marks those that already hold an
  // entry.
  logic [NUM_FLOWS-1:0] enabled_q;
  logic disable_valid;
  logic [FLOW_W-1:0] disable_flow;
  logic s2_gone;
  logic s3_gone;
  logic s4_gone;
  logic [LIST_DEPTH-1:0] discard;

  always_comb begin
    disable_valid = 1'b0;
    disable_flow  = '0;
    for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
      if (enabled_q[f] && !regs_dl_flow_ctl[f].enable && !disable_valid) begin
        disable_valid = 1'b1;
        disable_flow  = FLOW_W'(f);
      end
    end
  end

  function automatic logic disabled_now(input logic [FLOW_W-1:0] flow);
    return disable_valid && (flow == disable_flow);
  endfunction

  function automatic logic gone_now(input logic [FLOW_W-1:0] flow, input logic [PORT_W-1:0] port);
    return disabled_now(flow) || pb_rp_port_restart[port];
  endfunction

  assign ck_cm_discard = discard;
  assign ck_cm_disable_valid = disable_valid;
  assign ck_cm_disable_flow = disable_flow;
  assign ck_cm_entry_next = entry_wr;

  logic [PEND_W:0] pend_count;
  logic pend_space;

  assign pend_space = (pend_count < (PEND_W + 1)'(PEND_DEPTH));
  assign s5_go = s5_valid && pend_space && (!s5_query || pb_rp_vq_ready);
  assign advance = !s5_valid || s5_go;

  // A message for a slot that an earlier frame may still commit waits for that
  // commit, so that its valid-bit query sees the outcome.
  assign s4_wait = s4_valid && !s4.end_marker && hit_earlier && !hit_current && (status4 == RP_OK);
  assign entries_used = entry_wr - cm_ck_release;
  assign entry_last = LIST_IDX_W'(entry_wr - 1'b1);
  assign s4_full = s4_valid && !s4.end_marker && (entries_used == (LIST_IDX_W + 1)'(LIST_DEPTH));
  assign s4_hold = s4_wait || s4_full;
  assign advance_front = advance && !s4_hold;

  assign rp_pb_vq_valid = s5_valid && s5_query && pend_space;
  assign rp_pb_vq_flow = s5.entry.flow;
  assign rp_pb_vq_slot = s5.entry.slot;

  always_comb begin
    hit_current = 1'b0;
    hit_earlier = 1'b0;
    for (int unsigned i = 0; i < LIST_DEPTH; i++) begin
      if (cam_valid[i] && (cam_flow[i] == s4.header.flow_byte[FLOW_W-1:0])
          && (cam_slot[i] == s4_slot)) begin
        hit_current |= cam_current[i];
        hit_earlier |= !cam_current[i];
      end
    end
  end


  always_comb begin
    expected4 = s4_compressed ? s4_packed_bytes : s4_plain_bytes;
    size_bad4 = (20'(s4.header.payload_size) != expected4 + 20'(MSG_HDR_BYTES));
    // A payload size below the message header gives no data bytes, and one of 16,392
    // or more saturates, because it runs past any data field the walker passes. The
    // writer skips a dropped message by this count.
    if (s4.header.payload_size < 16'(MSG_HDR_BYTES)) begin
      data_bytes4 = '0;
    end else if (s4.header.payload_size >= 16'(2 ** MSG_BYTE_W + MSG_HDR_BYTES)) begin
      data_bytes4 = '1;
    end else begin
      data_bytes4 = MSG_BYTE_W'(s4.header.payload_size - 16'(MSG_HDR_BYTES));
    end

    tunnel_fields4 = '{
        flow_high: s4.header.flow_byte[7:6],
        payload_high: s4.header.payload_size[15:14],
        format: s4.header.format,
        n_byte: s4.header.n_byte
    };

    early4 = (s4_hf_ahead >= HF_DIST_W'(2))
             || ((s4_hf_ahead == HF_DIST_W'(1))
                 && (s4_ring_end > (RING_BYTE_W + 1)'(s4_swept_page_start)));
    if (s4_revision_bad) begin
      status4 = RP_REVISION;
    end else if (s4_tunnel) begin
      status4 = RP_TUNNEL;
    end else if (s4_unknown) begin
      status4 = RP_UNKNOWN;
    end else if (s4_field_bad || size_bad4) begin
      status4 = RP_FORMAT;
    end else if (s4_late) begin
      status4 = RP_LATE;
    end else if (early4) begin
      status4 = RP_EARLY;
    end else if (hit_current) begin
      status4 = RP_DUPLICATE;
    end else begin
      status4 = RP_OK;
    end

    // A tunneled message passes payload size bits 13:0 and its other header bytes
    if (CW_TUNNEL && (status4 == RP_TUNNEL)) begin
      message_bytes4 = s4.header.payload_size[MSG_BYTE_W-1:0];
      ring_byte4     = RING_BYTE_W'(tunnel_fields4);
    end else begin
      message_bytes4 = data_bytes4;
      ring_byte4     = s4_ring_byte;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      s5_query <= 1'b0;
      cam_valid <= '0;
      cam_current <= '0;
      entry_wr <= '0;
      frame_listed <= '0;
      enabled_q <= '0;
      s2_gone <= 1'b0;
      s3_gone <= 1'b0;
      s4_gone <= 1'b0;
      discard <= '0;
    end else if (regs_dl_clear) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      s5_query <= 1'b0;
      cam_valid <= '0;
      cam_current <= '0;
      entry_wr <= '0;
      frame_listed <= '0;
      for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
        enabled_q[f] <= regs_dl_flow_ctl[f].enable;
      end
      s2_gone <= 1'b0;
      s3_gone <= 1'b0;
      s4_gone <= 1'b0;
      discard <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
        enabled_q[f] <= regs_dl_flow_ctl[f].enable;
      end
      if (advance_front) begin
        s1_valid <= take;
        s2_valid <= s1_valid;
        s3_valid <= s2_valid;
        s4_valid <= s3_valid;
      end
      if (advance) begin
        s5_valid <= s4_valid && !s4_hold;
        s5_query <= s4_valid && !s4_hold && !s4.end_marker && (status4 == RP_OK);
      end

      // Stage marks for messages checked before a disable or a restart
      if (advance_front) begin
        s2_gone <= pb_rp_port_restart[cfg1.port];
        s3_gone <= s2_gone || gone_now(s2.header.flow_byte[FLOW_W-1:0], s2_cfg.port);
        s4_gone <= s3_gone || gone_now(s3.header.flow_byte[FLOW_W-1:0], s3_port);
      end else begin
        s2_gone <= s2_gone || gone_now(s2.header.flow_byte[FLOW_W-1:0], s2_cfg.port);
        s3_gone <= s3_gone || gone_now(s3.header.flow_byte[FLOW_W-1:0], s3_port);
        s4_gone <= s4_gone || gone_now(s4.header.flow_byte[FLOW_W-1:0], s4_port);
      end
      for (int unsigned i = 0; i < LIST_DEPTH; i++) begin
        if (disable_valid && (cam_flow[i] == disable_flow)) begin
          discard[i] <= 1'b1;
        end
      end

      // Entries leave the filter when decided
      if (cm_ck_clear_valid) begin
        cam_valid[cm_ck_clear_index] <= 1'b0;
      end

      // A dropped frame's entries, and a message past keep, leave the filter as the
      // frame end passes, so that later frames need not wait for their decision.
      if (advance_front && s4_valid && s4.end_marker) begin
        cam_current  <= '0;
        frame_listed <= '0;
        if (s4.frame_end.flags != '0) begin
          for (int unsigned i = 0; i < LIST_DEPTH; i++) begin
            if (cam_current[i]) begin
              cam_valid[i] <= 1'b0;
            end
          end
        end else if (s4.frame_end.keep < frame_listed) begin
          cam_valid[entry_last] <= 1'b0;
        end
      end else if (advance_front && s4_valid) begin
        cam_valid[entry_wr[LIST_IDX_W-1:0]] <= (status4 == RP_OK);
        cam_current[entry_wr[LIST_IDX_W-1:0]] <= 1'b1;
        discard[entry_wr[LIST_IDX_W-1:0]] <= s4_gone || gone_now(
            s4.header.flow_byte[FLOW_W-1:0], s4_port
        );
        entry_wr <= entry_wr + 1'b1;
        frame_listed <= frame_listed + 1'b1;
      end
    end
  end

  // Pipeline data, no control state
  always_ff @(posedge clk) begin
    if (advance_front) begin
      // STAGE 1
      s1 <= in_head;

      // STAGE 2
      s2 <= s1;
      s2_cfg <= '{
          compressed: cfg1.compressed,
          port: cfg1.port,
          mantissa: cfg1.mantissa,
          n_log2: cfg1.n_log2,
          slot_bytes: cfg1.slot_bytes
      };
      s2_revision_bad <= (s1.header.revision != regs_eth_cfg.revision);
      s2_unknown <= (s1.header.msg_type != regs_eth_cfg.type_iq) || !cfg1.enable;
      s2_tunnel <= CW_TUNNEL && (s1.header.msg_type == regs_eth_cfg.type_cw)
                   && (s1.header.msg_type != regs_eth_cfg.type_iq);
      s2_field_bad      <= (s1.header.flow_byte[7:FLOW_W] != '0)
                           || (s1.header.format != {cfg1.compressed, 2'b00, format_width1})
                           || (s1.header.n_byte != {5'd0, cfg1.n_log2})
                           || ((s1.header.x & X_W'(n1 - 5'd1)) != '0)
                           || (s1.header.z > Z_W'(Z_MAX));
      s2_slot <= s1.header.x >> cfg1.n_log2;
      s2_swept_slot <= swept1.x >> cfg1.n_log2;
      s2_width_samples <= (WIDTH_W + SAMPLES_W)'(cfg1.width) * (WIDTH_W + SAMPLES_W)'(cfg1.samples);
      s2_samples_total <= (SAMPLES_W + 4)'(cfg1.samples) << cfg1.n_log2;
      s2_play_rfn_diff <= 9'(signed'(s1.header.rfn - play1.rfn));
      s2_play_z_diff <= signed'(10'(s1.header.z)) - signed'(10'(play1.z));
      s2_play_x_diff <= signed'(10'(s1.header.x)) - signed'(10'(play1.x));
      s2_swept_rfn_diff <= 9'(signed'(s1.header.rfn - swept1.rfn));
      s2_swept_z_diff <= signed'(10'(s1.header.z)) - signed'(10'(swept1.z));
      s2_unnumbered <= !numbering1;

      // STAGE 3
      s3 <= s2;
      s3_compressed <= s2_cfg.compressed;
      s3_port <= s2_cfg.port;
      s3_mantissa <= s2_cfg.mantissa;
      s3_revision_bad <= s2_revision_bad;
      s3_tunnel <= s2_tunnel;
      s3_unknown <= s2_unknown;
      s3_field_bad <= s2_field_bad;
      s3_slot <= s2_slot;
      s3_plain_bytes <= ((20'(s2_width_samples) << (s2_cfg.n_log2 + 3'd1)) + 20'd7) >> 3;
      s3_blocks <= blocks2;
      s3_block_rest <= 4'(s2_samples_total - blocks2 * BLOCK_SAMPLES);
      s3_ring_byte <= RING_BYTE_W'(s2_slot) * RING_BYTE_W'(s2_cfg.slot_bytes);
      s3_swept_page      <= (RING_BYTE_W - 8)'((RING_BYTE_W'(s2_swept_slot)
                                                 * RING_BYTE_W'(s2_cfg.slot_bytes)) >> 8);
      s3_play_dist       <= DIST_W'(s2_play_rfn_diff) * BFS_PER_RF
                            + DIST_W'(s2_play_z_diff) * BFS_PER_HF
                            + DIST_W'(s2_play_x_diff);
      s3_swept_hf_dist <= HF_DIST_W'(s2_swept_rfn_diff) * HFS_PER_RF + HF_DIST_W'(s2_swept_z_diff);
      s3_unnumbered <= s2_unnumbered;

      // STAGE 4
      s4 <= s3;
      s4_compressed <= s3_compressed;
      s4_port <= s3_port;
      s4_revision_bad <= s3_revision_bad;
      s4_tunnel <= s3_tunnel;
      s4_unknown <= s3_unknown;
      s4_field_bad <= s3_field_bad;
      s4_slot <= s3_slot;
      s4_plain_bytes <= s3_plain_bytes;
      s4_packed_bytes     <= 20'(s3_blocks) * (20'(s3_mantissa) * 20'd3 + 20'd1)
                             + ((s3_block_rest != '0)
                                ? 20'd1 + ((20'(s3_block_rest) * 20'(s3_mantissa) + 20'd3) >> 2)
                                : 20'd0);
      s4_ring_byte <= s3_ring_byte;
      s4_ring_end         <= (RING_BYTE_W + 1)'(s3_ring_byte)
                             + (RING_BYTE_W + 1)'(s3.header.payload_size - 16'(MSG_HDR_BYTES));
      s4_swept_page_start <= {s3_swept_page, 8'd0};
      s4_late             <= s3_unnumbered
                             || ((s3_play_dist < 0) && (s3_play_dist >= -HALF_RF_SPAN))
                             || (s3_play_dist >= HALF_RF_SPAN);
      if (s3_swept_hf_dist < -HALF_HF_SPAN) begin
        s4_hf_ahead <= s3_swept_hf_dist + FULL_HF_SPAN;
      end else if (s3_swept_hf_dist >= HALF_HF_SPAN) begin
        s4_hf_ahead <= s3_swept_hf_dist - FULL_HF_SPAN;
      end else begin
        s4_hf_ahead <= s3_swept_hf_dist;
      end

      // STAGE 5
      s5                <= '0;
      s5.end_marker     <= s4.end_marker;
      s5.frame_end      <= s4.frame_end;
      s5.index          <= s4.index;
      s5.list_index     <= entry_wr[LIST_IDX_W-1:0];
      s5.data_offset    <= s4.data_offset;
      s5.data_bytes     <= message_bytes4;
      s5.ring_byte      <= ring_byte4;
      s5.write          <= (status4 == RP_OK);
      s5.entry.status   <= status4;
      s5.entry.flow     <= s4.header.flow_byte[FLOW_W-1:0];
      s5.entry.port     <= s4_port;
      s5.entry.slot     <= s4_slot;
      s5.entry.rfn      <= s4.header.rfn;
      s5.entry.z        <= s4.header.z;
      s5.entry.x        <= s4.header.x;
      s5.entry.seq      <= s4.header.seq;
      s5.entry.flushing <= pb_rp_flow_busy[s4.header.flow_byte[FLOW_W-1:0]];
    end
    if (advance_front && s4_valid && !s4.end_marker) begin
      cam_flow[entry_wr[LIST_IDX_W-1:0]] <= s4.header.flow_byte[FLOW_W-1:0];
      cam_slot[entry_wr[LIST_IDX_W-1:0]] <= s4_slot;
    end
  end

  // PENDING QUEUE AND VALID-BIT ANSWERS
  hfh_rp_msg_t                  pend_mem     [PEND_DEPTH];
  logic        [PEND_DEPTH-1:0] pend_query;
  logic        [    PEND_W-1:0] pend_wr;
  logic        [    PEND_W-1:0] pend_rd;
  logic        [PEND_DEPTH-1:0] answer_mem;
  logic        [    PEND_W-1:0] answer_wr;
  logic        [    PEND_W-1:0] answer_rd;
  logic        [      PEND_W:0] answer_count;
  logic        [      PEND_W:0] queries_open;
  logic                         answer_take;
  logic                         head_ready;
  logic                         head_set;
  logic                         pop;

  assign head_ready = (pend_count != '0) && (!pend_query[pend_rd] || (answer_count != '0));
  assign head_set = pend_query[pend_rd] && answer_mem[answer_rd];
  assign ck_wr_valid = head_ready;
  assign pop = head_ready && wr_ck_ready;

  // An answer without an open query is dropped, so that a late answer to a query
  // made before a downlink reset cannot shift the queue
  assign answer_take = pb_rp_vq_rsp_valid && (queries_open != '0);

  always_comb begin
    ck_wr_msg = pend_mem[pend_rd];
    if (head_set) begin
      ck_wr_msg.write = 1'b0;
      ck_wr_msg.entry.status = RP_DUPLICATE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wr      <= '0;
      pend_rd      <= '0;
      pend_count   <= '0;
      pend_query   <= '0;
      answer_wr    <= '0;
      answer_rd    <= '0;
      answer_count <= '0;
      queries_open <= '0;
    end else if (regs_dl_clear) begin
      pend_wr      <= '0;
      pend_rd      <= '0;
      pend_count   <= '0;
      pend_query   <= '0;
      answer_wr    <= '0;
      answer_rd    <= '0;
      answer_count <= '0;
      queries_open <= '0;
    end else begin
      if (s5_go) begin
        pend_wr             <= pend_wr + 1'b1;
        pend_query[pend_wr] <= s5_query;
      end
      if (pop) begin
        pend_rd <= pend_rd + 1'b1;
      end
      pend_count <= pend_count + (PEND_W + 1)'(s5_go) - (PEND_W + 1)'(pop);
      if (answer_take) begin
        answer_wr <= answer_wr + 1'b1;
      end
      queries_open <= queries_open + (PEND_W + 1)'(rp_pb_vq_valid && pb_rp_vq_ready)
                      - (PEND_W + 1)'(answer_take);
      if (pop && pend_query[pend_rd]) begin
        answer_rd <= answer_rd + 1'b1;
      end
      answer_count <= answer_count + (PEND_W + 1)'(answer_take)
                      - (PEND_W + 1)'(pop && pend_query[pend_rd]);
    end
  end

  always_ff @(posedge clk) begin
    if (s5_go) begin
      pend_mem[pend_wr] <= s5;
    end
    if (answer_take) begin
      answer_mem[answer_wr] <= pb_rp_vq_rsp_set;
    end
  end

endmodule
