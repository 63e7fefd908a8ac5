// Playout table walker turning a port's BF into container descriptors with their valid checks.
module hfh_playout_walker
  import hfh_pkg::*;
  import hfh_playout_pkg::*;
#(
    parameter  bit          COMPRESSION = 1'b0,
    parameter  int unsigned DESC_DEPTH  = 16,
    parameter  int unsigned VCHK_DEPTH  = 8,
    parameter  int unsigned OUT_DEPTH   = 4,
    localparam int unsigned OUT_CNT_W   = $clog2(OUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // Only the port fields that size the IQ block are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_port_cfg_t    [NUM_PORTS-1:0]                regs_port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input hfh_dl_flow_ctl_t [NUM_FLOWS-1:0]                regs_dl_flow_ctl,
    input hfh_table_range_t [          1:0][NUM_PORTS-1:0] regs_dl_range,
    input hfh_table_sel_t   [NUM_PORTS-1:0]                regs_dl_table_sel,
    input logic                                            regs_dl_clear,

    // FORMAT AND TABLE READS
    output logic                               pl_regs_fmt_req,
    output logic             [     FLOW_W-1:0] pl_regs_fmt_flow,
    // Ring map and window fields belong to the page buffer and parser.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_dl_flow_fmt_t                   regs_pl_fmt,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               pl_regs_table_req,
    output logic                               pl_regs_table_copy,
    output logic             [TABLE_IDX_W-1:0] pl_regs_table_index,
    input  hfh_table_entry_t                   regs_pl_table_entry,

    // JOBS
    output logic                 wk_idle,
    input  logic                 job_take,
    input  logic [   PORT_W-1:0] job_port,
    input  logic [RFN_LOW_W-1:0] job_rfn,
    input  logic [      X_W-1:0] job_x,
    input  logic [FB_SLOT_W-1:0] job_slot,
    input  logic [NUM_PORTS-1:0] job_jump,
    output logic                 wk_end_valid,  // last descriptor of a job resolved
    output logic [   PORT_W-1:0] wk_end_port,

    // VALID CHECK
    output logic                  pl_pb_vchk_valid,
    input  logic                  pb_pl_vchk_ready,
    output logic [    FLOW_W-1:0] pl_pb_vchk_flow,
    output logic [MSG_SLOT_W-1:0] pl_pb_vchk_slot,
    input  logic                  pb_pl_vchk_rsp_valid,
    input  logic                  pb_pl_vchk_rsp_set,

    // DESCRIPTORS TO THE CUTTER
    output logic         [OUT_CNT_W-1:0] wk_ct_count,
    output hfh_pl_desc_t [          1:0] wk_ct_desc,
    input  logic         [          1:0] ct_wk_pop,

    output hfh_flow_evt_t pl_regs_evt
);

  localparam int unsigned DESC_W = $bits(hfh_pl_desc_t);
  localparam int unsigned BFP_W = $bits(hfh_pl_bfp_t);
  // The format of compressed containers closes the descriptor and is left
  // out of the queues when the build has no decompressors.
  localparam int unsigned DESC_STORED_W = COMPRESSION ? DESC_W : DESC_W - BFP_W;
  localparam int unsigned DESC_CNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned VCHK_CNT_W = $clog2(VCHK_DEPTH + 1);
  localparam int unsigned VREQ_W = FLOW_W + MSG_SLOT_W;
  localparam int unsigned MAX_NLOG = 4;
  localparam int unsigned BLOCK_NUM_W = MSG_SAMPLES_W - 3;  // blocks of a message
  localparam int unsigned RECIP_W = MSG_SAMPLES_W + 16;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_SETUP,
    WALK_ENTRIES
  } walk_state_e;

  // JOB STATE
  walk_state_e                                      state_q;
  logic         [       PORT_W-1:0]                 port_q;
  logic         [    RFN_LOW_W-1:0]                 rfn_q;
  logic         [          X_W-1:0]                 x_q;
  logic         [    FB_SLOT_W-1:0]                 slot_q;
  logic                                             copy_q;
  logic         [  TABLE_IDX_W-1:0]                 index_q;
  logic         [  TABLE_CNT_W-1:0]                 left_q;
  logic         [     BF_BIT_W-1:0]                 iq_base_q;  // 8m, first IQ bit of the BF

  // STAGE REGISTERS
  logic                                             s1_valid_q;
  logic                                             s1_last_q;
  logic         [       PORT_W-1:0]                 s1_port_q;
  logic         [    FB_SLOT_W-1:0]                 s1_slot_q;
  logic         [          X_W-1:0]                 s1_x_q;

  logic                                             sf_valid_q;
  logic                                             sf_last_q;
  logic                                             sf_play_q;
  logic         [       PORT_W-1:0]                 sf_port_q;
  logic         [    FB_SLOT_W-1:0]                 sf_slot_q;
  logic         [       FLOW_W-1:0]                 sf_flow_q;
  logic         [     BF_BIT_W-1:0]                 sf_dst_q;
  logic         [   MSG_SLOT_W-1:0]                 sf_msg_slot_q;
  logic         [     MAX_NLOG-1:0]                 sf_bf_index_q;

  logic                                             s2_valid_q;
  logic                                             s2_last_q;
  logic                                             s2_play_q;
  logic         [       PORT_W-1:0]                 s2_port_q;
  logic         [    FB_SLOT_W-1:0]                 s2_slot_q;
  logic         [       FLOW_W-1:0]                 s2_flow_q;
  logic         [     BF_BIT_W-1:0]                 s2_dst_q;
  logic         [   MSG_SLOT_W-1:0]                 s2_msg_slot_q;
  logic                                             s2_check_q;
  logic         [     MAX_NLOG-1:0]                 s2_bf_index_q;
  logic         [   CONT_BIT_W-1:0]                 s2_bits_q;
  logic         [   MSG_BYTE_W-1:0]                 s2_slot_bytes_q;
  logic                                             s2_compressed_q;
  logic         [      WIDTH_W-1:0]                 s2_mantissa_q;
  logic         [      WIDTH_W-1:0]                 s2_width_q;
  logic         [MSG_SAMPLES_W-1:0]                 s2_first_sample_q;
  logic         [MSG_SAMPLES_W-1:0]                 s2_end_sample_q;

  logic                                             s3_valid_q;
  logic                                             s3_last_q;
  logic                                             s3_play_q;
  logic         [       PORT_W-1:0]                 s3_port_q;
  logic         [    FB_SLOT_W-1:0]                 s3_slot_q;
  logic         [       FLOW_W-1:0]                 s3_flow_q;
  logic         [     BF_BIT_W-1:0]                 s3_dst_q;
  logic         [   MSG_SLOT_W-1:0]                 s3_msg_slot_q;
  logic                                             s3_check_q;
  logic         [   CONT_BIT_W-1:0]                 s3_bits_q;
  logic         [   RING_BIT_W-1:0]                 s3_msg_bit_q;  // first bit of the message
  logic         [   RING_BIT_W-1:0]                 s3_bf_bit_q;  // container offset in the message
  logic                                             s3_compressed_q;
  logic         [      WIDTH_W-1:0]                 s3_mantissa_q;
  logic         [      WIDTH_W-1:0]                 s3_width_q;
  logic         [  BLOCK_NUM_W-1:0]                 s3_first_block_q;
  logic         [  BLOCK_POS_W-1:0]                 s3_first_pos_q;
  logic         [  BLOCK_NUM_W-1:0]                 s3_end_block_q;
  logic         [  BLOCK_POS_W-1:0]                 s3_end_pos_q;

  // FIFO SIGNALS
  logic                                             desc_push;
  logic                                             desc_pop;
  logic         [   DESC_CNT_W-1:0]                 desc_count_q;
  logic                                             desc_head_valid;
  logic         [DESC_STORED_W-1:0]                 desc_head_stored;
  // Only the cutter looks at the second entry of a FIFO, and the minimal
  // build stores no decompression fields.
  /* verilator lint_off UNUSEDSIGNAL */
  hfh_pl_desc_t                                     desc_in;
  hfh_pl_desc_t                                     desc_head;
  logic                                             vreq_push;
  logic         [       VREQ_W-1:0]                 vreq_in;
  logic         [              1:0]                 vreq_pop;
  logic         [   VCHK_CNT_W-1:0]                 vreq_count;
  logic         [              1:0][    VREQ_W-1:0] vreq_head;
  logic         [              1:0]                 vrsp_pop;
  logic         [   VCHK_CNT_W-1:0]                 vrsp_count;
  logic         [              1:0][           0:0] vrsp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             out_push;
  logic         [              1:0][    DESC_W-1:0] out_head_raw;
  logic         [   VCHK_CNT_W-1:0]                 vchk_outstanding_q;

  // PER-FLOW MESSAGE STATE
  // Indexed by flow ID, never by table index, because the two copies can
  // place a flow at different indices while ports switch at different times.
  logic         [    NUM_FLOWS-1:0]                 flow_checked_q;
  logic         [    NUM_FLOWS-1:0]                 flow_valid_q;
  logic         [    NUM_FLOWS-1:0][MSG_SLOT_W-1:0] flow_tag_q;
  logic         [    NUM_FLOWS-1:0]                 visited_q;  // flows met in the current job

  // WALK
  logic         [              2:0]                 in_flight;
  logic                                             credit;
  logic                                             issue;

  assign in_flight = 3'(s1_valid_q) + 3'(sf_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q);
  assign credit    = ((DESC_CNT_W + 1)'(desc_count_q) + (DESC_CNT_W + 1)'(in_flight) <
                      (DESC_CNT_W + 1)'(DESC_DEPTH)) &&
                     ((VCHK_CNT_W + 1)'(vreq_count) + (VCHK_CNT_W + 1)'(s1_valid_q) +
                      (VCHK_CNT_W + 1)'(sf_valid_q) < (VCHK_CNT_W + 1)'(VCHK_DEPTH));
  assign issue = (state_q == WALK_ENTRIES) && credit;
  assign wk_idle = (state_q == WALK_IDLE);

  // The previous copy serves BFs of radio frames before the flip
  hfh_table_sel_t                 setup_sel;
  logic           [RFN_LOW_W-1:0] setup_distance;
  logic                           setup_copy;

  assign setup_sel = regs_dl_table_sel[port_q];
  assign setup_distance = rfn_q - setup_sel.flip_rfn;
  assign setup_copy     = (setup_sel.pending && setup_distance[RFN_LOW_W-1]) ? !setup_sel.active
                                                                              : setup_sel.active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= WALK_IDLE;
      port_q    <= '0;
      rfn_q     <= '0;
      x_q       <= '0;
      slot_q    <= '0;
      copy_q    <= 1'b0;
      index_q   <= '0;
      left_q    <= '0;
      iq_base_q <= '0;
    end else begin
      case (state_q)
        WALK_IDLE: begin
          if (job_take) begin
            state_q <= WALK_SETUP;
            port_q  <= job_port;
            rfn_q   <= job_rfn;
            x_q     <= job_x;
            slot_q  <= job_slot;
          end
        end

        WALK_SETUP: begin
          copy_q    <= setup_copy;
          index_q   <= regs_dl_range[setup_copy][port_q].first;
          left_q    <= regs_dl_clear ? '0 : regs_dl_range[setup_copy][port_q].count;
          iq_base_q <= BF_BIT_W'(option_mult(regs_port_cfg[port_q].option)) << 3;
          state_q   <= WALK_ENTRIES;
        end

        WALK_ENTRIES: begin
          if (issue) begin
            if (left_q == '0) begin
              state_q <= WALK_IDLE;
            end else begin
              index_q <= index_q + 1'b1;
              left_q  <= left_q - 1'b1;
            end
          end
        end

        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  // STAGE 1 TABLE ENTRY
  // The entry comes back the cycle after the index is issued. The flow's
  // broadcast control decides whether it plays, and its format is asked for.
  assign pl_regs_table_req   = issue;
  assign pl_regs_table_copy  = copy_q;
  assign pl_regs_table_index = index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s1_last_q  <= (left_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_port_q <= port_q;
      s1_slot_q <= slot_q;
      s1_x_q    <= x_q;
    end
  end

  hfh_dl_flow_ctl_t                s1_ctl;
  logic             [  NLOG_W-1:0] s1_nlog;
  logic             [MAX_NLOG-1:0] s1_index_mask;

  assign s1_ctl           = regs_dl_flow_ctl[regs_pl_table_entry.flow];
  assign s1_nlog          = (s1_ctl.n_log2 > NLOG_W'(MAX_NLOG)) ? NLOG_W'(MAX_NLOG) : s1_ctl.n_log2;
  assign s1_index_mask    = MAX_NLOG'((5'd1 << s1_nlog) - 1'b1);
  assign pl_regs_fmt_req  = s1_valid_q && !s1_last_q;
  assign pl_regs_fmt_flow = regs_pl_table_entry.flow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_valid_q <= 1'b0;
      sf_last_q  <= 1'b0;
      sf_play_q  <= 1'b0;
    end else begin
      sf_valid_q <= s1_valid_q;
      sf_last_q <= s1_last_q;
      sf_play_q  <= s1_valid_q && !s1_last_q && s1_ctl.enable && (s1_ctl.port == s1_port_q) &&
                    !regs_dl_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      sf_port_q     <= s1_port_q;
      sf_slot_q     <= s1_slot_q;
      sf_flow_q     <= regs_pl_table_entry.flow;
      sf_dst_q      <= iq_base_q + regs_pl_table_entry.offset;
      sf_msg_slot_q <= s1_x_q >> s1_nlog;
      sf_bf_index_q <= s1_x_q[MAX_NLOG-1:0] & s1_index_mask;
    end
  end

  // STAGE 2 FLOW FORMAT AND CHECK
  // The format read returns garbage for a flow that does not play, which
  // is harmless because its descriptor is never pushed. The valid bit is
  // asked for at the first BF of a message, and again when the flow state
  // belongs to another message, as after a table switch. The request
  // leaves two stages ahead of its descriptor.
  logic sf_play;
  logic sf_compressed;
  logic sf_check;

  assign sf_play = sf_play_q && !regs_dl_clear;
  assign sf_compressed = COMPRESSION && regs_pl_fmt.compressed;
  assign sf_check = (sf_bf_index_q == '0) || !flow_checked_q[sf_flow_q] ||
                    (flow_tag_q[sf_flow_q] != sf_msg_slot_q);
  assign vreq_push = sf_valid_q && !sf_last_q && sf_play && (regs_pl_fmt.width != '0) &&
                     (regs_pl_fmt.samples != '0) && sf_check;
  assign vreq_in = {sf_flow_q, sf_msg_slot_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_play_q  <= 1'b0;
    end else begin
      s2_valid_q <= sf_valid_q;
      s2_last_q  <= sf_last_q;
      s2_play_q  <= sf_play;
    end
  end

  always_ff @(posedge clk) begin
    if (sf_valid_q) begin
      s2_port_q <= sf_port_q;
      s2_slot_q <= sf_slot_q;
      s2_flow_q <= sf_flow_q;
      s2_dst_q <= sf_dst_q;
      s2_msg_slot_q <= sf_msg_slot_q;
      s2_bf_index_q <= sf_bf_index_q;
      s2_check_q <= sf_check;
      s2_bits_q <= (CONT_BIT_W'(regs_pl_fmt.width) * CONT_BIT_W'(regs_pl_fmt.samples)) << 1;
      s2_slot_bytes_q <= regs_pl_fmt.slot_bytes;
      s2_compressed_q <= sf_compressed;
      s2_mantissa_q <= regs_pl_fmt.mantissa;
      s2_width_q <= regs_pl_fmt.width;
      s2_first_sample_q <= MSG_SAMPLES_W'(regs_pl_fmt.samples) * MSG_SAMPLES_W'(sf_bf_index_q);
      s2_end_sample_q   <= MSG_SAMPLES_W'(regs_pl_fmt.samples) * MSG_SAMPLES_W'(sf_bf_index_q) +
                           MSG_SAMPLES_W'(regs_pl_fmt.samples);
    end
  end

  // STAGE 3 MESSAGE POSITION

  // Block numbers are sample numbers over 12, taken as a multiply by
  // 5,462 / 2^16, which is exact below 8,192 samples.
  function automatic logic [BLOCK_NUM_W-1:0] block_of(input logic [MSG_SAMPLES_W-1:0] sample);
    logic [RECIP_W-1:0] product;
    product  = RECIP_W'(sample) * RECIP_W'(13'd5462);
    block_of = BLOCK_NUM_W'(product >> 16);
  endfunction

  function automatic logic [BLOCK_POS_W-1:0] pos_in_block(input logic [MSG_SAMPLES_W-1:0] sample,
                                                          input logic [BLOCK_NUM_W-1:0] block);
    pos_in_block = BLOCK_POS_W'(sample - MSG_SAMPLES_W'(block) * MSG_SAMPLES_W'(BFP_BLOCK));
  endfunction

  logic [BLOCK_NUM_W-1:0] s2_first_block;
  logic [BLOCK_NUM_W-1:0] s2_end_block;

  assign s2_first_block = block_of(s2_first_sample_q);
  assign s2_end_block   = block_of(s2_end_sample_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_last_q  <= 1'b0;
      s3_play_q  <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_last_q  <= s2_last_q;
      s3_play_q  <= s2_play_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_port_q        <= s2_port_q;
      s3_slot_q        <= s2_slot_q;
      s3_flow_q        <= s2_flow_q;
      s3_dst_q         <= s2_dst_q;
      s3_msg_slot_q    <= s2_msg_slot_q;
      s3_check_q       <= s2_check_q;
      s3_bits_q        <= s2_bits_q;
      s3_msg_bit_q     <= (RING_BIT_W'(s2_msg_slot_q) * RING_BIT_W'(s2_slot_bytes_q)) << 3;
      s3_bf_bit_q      <= RING_BIT_W'(s2_bf_index_q) * RING_BIT_W'(s2_bits_q);
      s3_compressed_q  <= s2_compressed_q;
      s3_mantissa_q    <= s2_mantissa_q;
      s3_width_q       <= s2_width_q;
      s3_first_block_q <= s2_first_block;
      s3_first_pos_q   <= pos_in_block(s2_first_sample_q, s2_first_block);
      s3_end_block_q   <= s2_end_block;
      s3_end_pos_q     <= pos_in_block(s2_end_sample_q, s2_end_block);
    end
  end

  // STAGE 4 RING POSITION
  logic [RING_BIT_W-1:0] s3_ring_bit;

  assign s3_ring_bit = s3_msg_bit_q + s3_bf_bit_q;

  // A compressed container starting inside a block takes the block's
  // exponent from the flow's previous BF, which the decompressors keep.
  // Without that BF it starts at the exponent byte and skips the samples
  // before its own.
  function automatic logic [PIECE_LEN_W-1:0] piece_cap(input logic [WIDTH_W-1:0] width,
                                                       input logic [WIDTH_W-1:0] mantissa);
    logic [4:0] samples;  // whole output samples in 256 bits
    logic [CONT_BIT_W-1:0] cap;
    // The register block never compresses w = 8, so its pieces stop at 14
    // samples like those of w = 9, and the decompressors need 14 lanes.
    case (width)
      5'd8, 5'd9: samples = 5'd14;
      5'd10: samples = 5'd12;
      5'd11: samples = 5'd11;
      5'd12: samples = 5'd10;
      5'd13: samples = 5'd9;
      5'd14: samples = 5'd9;
      5'd15: samples = 5'd8;
      5'd16: samples = 5'd8;
      5'd17: samples = 5'd7;
      5'd18: samples = 5'd7;
      default: samples = 5'd6;
    endcase
    cap = CONT_BIT_W'(samples - 1'b1) * (CONT_BIT_W'(mantissa) << 1) + 1'b1;
    piece_cap = (cap > CONT_BIT_W'(ROW_W)) ? PIECE_LEN_W'(ROW_W) : PIECE_LEN_W'(cap);
  endfunction

  logic                   s3_fallback;
  logic [ RING_BIT_W-1:0] s3_block_bits;
  logic [BLOCK_BIT_W-1:0] s3_first_offset;
  logic [ RING_BIT_W-1:0] s3_source_start;
  logic [ RING_BIT_W-1:0] s3_source_end;

  assign s3_fallback = s3_check_q && (s3_first_pos_q != '0);
  assign s3_block_bits = RING_BIT_W'(4'd8) + RING_BIT_W'(5'd24) * RING_BIT_W'(s3_mantissa_q);
  assign s3_first_offset = (s3_first_pos_q != '0) ? BLOCK_BIT_W'(4'd8) + BLOCK_BIT_W'(s3_first_pos_q) *
      (BLOCK_BIT_W'(s3_mantissa_q) << 1) : '0;
  assign s3_source_start = s3_msg_bit_q + RING_BIT_W'(s3_first_block_q) * s3_block_bits +
      (s3_fallback ? '0 : RING_BIT_W'(s3_first_offset));
  assign s3_source_end   = s3_msg_bit_q + RING_BIT_W'(s3_end_block_q) * s3_block_bits +
      ((s3_end_pos_q != '0) ? RING_BIT_W'(4'd8) + RING_BIT_W'(s3_end_pos_q) *
       (RING_BIT_W'(s3_mantissa_q) << 1) : '0);

  always_comb begin
    desc_in          = '0;
    desc_in.last     = s3_last_q;
    desc_in.port     = s3_port_q;
    desc_in.slot     = s3_slot_q;
    desc_in.flow     = s3_flow_q;
    desc_in.check    = s3_check_q && !s3_last_q;
    desc_in.msg_slot = s3_msg_slot_q;
    desc_in.ring_bit = s3_ring_bit;
    desc_in.bits     = s3_bits_q;
    desc_in.dst_bit  = s3_dst_q;
    desc_in.cap      = PIECE_LEN_W'(ROW_W);
    if (s3_compressed_q && !s3_last_q) begin
      desc_in.ring_bit       = s3_source_start;
      desc_in.bits           = CONT_BIT_W'(s3_source_end - s3_source_start);
      desc_in.cap            = piece_cap(s3_width_q, s3_mantissa_q);
      desc_in.bfp.compressed = 1'b1;
      desc_in.bfp.mantissa   = s3_mantissa_q;
      desc_in.bfp.width      = s3_width_q;
      desc_in.bfp.offset     = s3_fallback ? '0 : s3_first_offset;
      desc_in.bfp.skip       = s3_fallback ? s3_first_pos_q : '0;
    end
  end

  assign desc_push = s3_valid_q && (s3_last_q || (s3_play_q && (s3_bits_q != '0)));

  // Descriptors wait for their valid bits in a register file. The count
  // includes entries still on their way to the head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_count_q <= '0;
    end else begin
      desc_count_q <= desc_count_q + DESC_CNT_W'(desc_push) - DESC_CNT_W'(desc_pop);
    end
  end

  hfh_playout_ram_fifo #(
      .WIDTH(DESC_STORED_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (desc_push),
      .push_data (desc_in[DESC_W-1-:DESC_STORED_W]),
      .pop       (desc_pop),
      .head_valid(desc_head_valid),
      .head      (desc_head_stored)
  );

  if (DESC_STORED_W == DESC_W) begin : g_desc_whole
    assign desc_head = desc_head_stored;
  end else begin : g_desc_upper
    assign desc_head = {desc_head_stored, (DESC_W - DESC_STORED_W)'(0)};
  end

  // VALID CHECK REQUESTS
  // The page buffer cannot stall its answers, so a request goes out only
  // when its answer has a place in the response FIFO.
  logic vchk_fire;

  assign pl_pb_vchk_valid = (vreq_count != '0) &&
                            ((VCHK_CNT_W + 1)'(vchk_outstanding_q) + (VCHK_CNT_W + 1)'(vrsp_count) <
                             (VCHK_CNT_W + 1)'(VCHK_DEPTH));
  assign {pl_pb_vchk_flow, pl_pb_vchk_slot} = vreq_head[0];
  assign vchk_fire = pl_pb_vchk_valid && pb_pl_vchk_ready;
  assign vreq_pop = {1'b0, vchk_fire};

  hfh_playout_fifo #(
      .WIDTH(VREQ_W),
      .DEPTH(VCHK_DEPTH)
  ) u_vreq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (vreq_push),
      .push_data(vreq_in),
      .pop      (vreq_pop),
      .count    (vreq_count),
      .head     (vreq_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vchk_outstanding_q <= '0;
    end else begin
      vchk_outstanding_q <= vchk_outstanding_q + VCHK_CNT_W'(vchk_fire) -
                            VCHK_CNT_W'(pb_pl_vchk_rsp_valid);
    end
  end

  hfh_playout_fifo #(
      .WIDTH(1),
      .DEPTH(VCHK_DEPTH)
  ) u_vrsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pb_pl_vchk_rsp_valid),
      .push_data(pb_pl_vchk_rsp_set),
      .pop      (vrsp_pop),
      .count    (vrsp_count),
      .head     (vrsp_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited_q <= '0;
    end else if (s2_valid_q && s2_last_q) begin
      visited_q <= '0;
    end else if (s2_valid_q && s2_play_q) begin
      visited_q[s2_flow_q] <= 1'b1;
    end
  end

  // RESOLVE
  logic resolve;
  logic resolve_set;
  logic resolve_play;
  logic resolve_lost;

  assign resolve      = desc_head_valid && (!desc_head.check || (vrsp_count != '0)) &&
                        (wk_ct_count < OUT_CNT_W'(OUT_DEPTH));
  assign resolve_set = vrsp_head[0][0];
  assign resolve_play = desc_head.check ? resolve_set :
                        (flow_checked_q[desc_head.flow] && flow_valid_q[desc_head.flow] &&
                         (flow_tag_q[desc_head.flow] == desc_head.msg_slot));
  // A flow disabled since the walk had its valid bit flushed, which is no loss
  assign resolve_lost = !resolve_set && !regs_dl_clear && regs_dl_flow_ctl[desc_head.flow].enable;
  assign desc_pop = resolve;
  assign vrsp_pop = {1'b0, resolve && desc_head.check};
  assign out_push = resolve && (desc_head.last || (resolve_play && !regs_dl_clear));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_end_valid <= 1'b0;
      wk_end_port  <= '0;
    end else begin
      wk_end_valid <= resolve && desc_head.last;
      wk_end_port  <= desc_head.port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_checked_q <= '0;
      flow_valid_q   <= '0;
      flow_tag_q     <= '0;
      pl_regs_evt    <= '0;
    end else begin
      pl_regs_evt      <= '0;
      pl_regs_evt.id   <= CNT_DL_LOST;
      pl_regs_evt.flow <= desc_head.flow;
      if (resolve && desc_head.check) begin
        flow_checked_q[desc_head.flow] <= 1'b1;
        flow_valid_q[desc_head.flow]   <= resolve_set;
        flow_tag_q[desc_head.flow]     <= desc_head.msg_slot;
        pl_regs_evt.valid              <= resolve_lost;
      end
      // A flow missing from its port's BF loses its state, so that it asks
      // for the valid bit again when it comes back in the middle of a message.
      for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
        if (!regs_dl_flow_ctl[flow].enable || regs_dl_clear ||
            job_jump[regs_dl_flow_ctl[flow].port] ||
            (s2_valid_q && s2_last_q && !visited_q[flow] &&
             (regs_dl_flow_ctl[flow].port == s2_port_q))) begin
          flow_checked_q[flow] <= 1'b0;
        end
      end
    end
  end

  // OUTPUT FIFO
  hfh_playout_fifo #(
      .WIDTH   (DESC_W),
      .DEPTH   (OUT_DEPTH),
      .STORED_W(DESC_STORED_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(desc_head),
      .pop      (ct_wk_pop),
      .count    (wk_ct_count),
      .head     (out_head_raw)
  );

  assign wk_ct_desc[0] = out_head_raw[0];
  assign wk_ct_desc[1] = out_head_raw[1];

endmodule
