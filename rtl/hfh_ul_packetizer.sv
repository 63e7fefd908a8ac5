// Uplink packetizer, builds eCPRI frames around the demapper's message data.
module hfh_ul_packetizer
  import hfh_pkg::*;
#(
    parameter int unsigned FRAME_FIFO_DEPTH = 288,  // beats, holds the largest frame of 282
    parameter int unsigned FRAME_QUEUE_DEPTH = 32,  // whole frames waiting
    parameter int unsigned DESC_DEPTH = 4,
    parameter int unsigned ROOM_BEATS = 32,  // line room for a control-word pick
    parameter int unsigned TAG_DEPTH = 128  // IQ messages between header and MAC
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // The downlink filter fields (local_mac, rx_vlan_check) are not used on transmit.
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_eth_cfg_t                 regs_eth_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         regs_ul_clear,
    input logic         [UL_TICK_W-1:0] sch_pk_tick,    // local BF of this cycle

    // DEMAPPER
    // One descriptor per message in pick order, then its data beats, last on the final one.
    input  logic                dm_pk_desc_valid,
    output logic                pk_dm_desc_ready,
    // The ring position, BF count, port and container size of a pick are not sent.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_ul_pick_t        dm_pk_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                dm_pk_data_valid,
    output logic                pk_dm_data_ready,
    input  hfh_msg_beat_t       dm_pk_data,
    input  logic          [5:0] cp_pk_held_beats,  // beats still inside the compressor, held at 63

    // MAC TRANSMIT
    output logic                   hfh_mac_tx_tvalid,
    input  logic                   mac_hfh_tx_tready,
    output logic [     AXIS_W-1:0] hfh_mac_tx_tdata,
    output logic [AXIS_KEEP_W-1:0] hfh_mac_tx_tkeep,
    output logic                   hfh_mac_tx_tlast,

    output logic            pk_sch_room,           // fewer than ROOM_BEATS beats not yet sent
    output logic            pk_regs_idle,
    output hfh_flow_evt_t   pk_regs_evt,
    output hfh_flow_evt_t   pk_regs_deadline_evt,
    input  logic            regs_pk_evt_ready,     // room for the events of one more judged tag
    output hfh_global_evt_t pk_regs_global_evt
);

  localparam int unsigned DESC_PTR_W = unsigned'($clog2(DESC_DEPTH));
  localparam int unsigned DESC_CNT_W = DESC_PTR_W + 1;
  localparam int unsigned CHUNK_BYTES = 64;
  localparam int unsigned CHUNK_CNT_W = unsigned'($clog2(CHUNK_BYTES + 1));
  localparam int unsigned HDR_BYTES = ECPRI_HDR_BYTES + MSG_HDR_BYTES;
  localparam int unsigned ETH_BYTES = 14;
  localparam int unsigned VLAN_BYTES = 4;
  localparam int unsigned LEN_W = MSG_BYTE_W + 1;
  localparam int unsigned MSG_CNT_W = 7;
  localparam int unsigned BEAT_CNT_W = 6;
  localparam int unsigned FIFO_PTR_W = unsigned'($clog2(FRAME_FIFO_DEPTH));
  localparam int unsigned FIFO_CNT_W = FIFO_PTR_W + 1;
  localparam int unsigned QUEUE_PTR_W = unsigned'($clog2(FRAME_QUEUE_DEPTH));
  localparam int unsigned QUEUE_CNT_W = QUEUE_PTR_W + 1;
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CNT_W = 2;
  localparam int unsigned REALIGN_FILL_W = unsigned'($clog2(CHUNK_BYTES + AXIS_BYTES + 1));
  localparam int unsigned ASSEMBLY_W = REALIGN_FILL_W + 1;  // realigner and rounding
  localparam int unsigned HELD_W = FIFO_CNT_W + 1;
  localparam int unsigned BEAT_SHIFT = unsigned'($clog2(AXIS_BYTES));  // bytes to beats

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic                    cw;
    logic [SEQ_W-1:0]        seq;
    logic [RFN_LOW_W-1:0]    rfn;
    logic [Z_W-1:0]          z;
    logic [X_W-1:0]          x;
    logic [MSG_BYTE_W-1:0]   data_bytes;
    logic [7:0]              format;
    logic [NLOG_W-1:0]       n_log2;
    logic [LEN_W-1:0]        len;          // headers and data
    logic [LEN_W-1:0]        len_aligned;  // rounded up to 4 bytes
    logic [UL_TICK_W-1:0]    deadline;
  } desc_t;

  typedef struct packed {
    logic [AXIS_W-1:0]     data;
    logic [BEAT_CNT_W-1:0] nbytes;
    logic                  last;
  } frame_beat_t;

  typedef struct packed {
    logic [FIFO_PTR_W-1:0] last_beat;    // beats of the frame less one
    logic [BEAT_CNT_W-1:0] last_nbytes;
  } frame_info_t;

  logic clear;

  assign clear = regs_ul_clear;

  // DESCRIPTOR FIFO
  desc_t                  desc_mem      [DESC_DEPTH];
  desc_t                  desc_in;
  desc_t                  desc_head;
  logic  [     LEN_W-1:0] desc_next_len;
  logic  [DESC_PTR_W-1:0] desc_wr_ptr;
  logic  [DESC_PTR_W-1:0] desc_rd_ptr;
  logic  [DESC_CNT_W-1:0] desc_count;
  logic                   desc_push;
  logic                   desc_pop;
  logic  [     LEN_W-1:0] desc_len;

  assign pk_dm_desc_ready = !clear && (desc_count < DESC_CNT_W'(DESC_DEPTH));
  assign desc_push = dm_pk_desc_valid && pk_dm_desc_ready;
  assign desc_len = LEN_W'(dm_pk_desc.data_bytes) + LEN_W'(HDR_BYTES);

  always_comb begin
    desc_in.flow = dm_pk_desc.flow;
    desc_in.cw = dm_pk_desc.cw;
    desc_in.seq = dm_pk_desc.seq;
    desc_in.rfn = dm_pk_desc.rfn;
    desc_in.z = dm_pk_desc.z;
    desc_in.x = dm_pk_desc.x;
    desc_in.data_bytes = dm_pk_desc.data_bytes;
    desc_in.format = {
      dm_pk_desc.compressed, 2'b00, dm_pk_desc.compressed ? dm_pk_desc.mantissa : dm_pk_desc.width
    };
    desc_in.n_log2 = dm_pk_desc.n_log2;
    desc_in.len = desc_len;
    desc_in.len_aligned = (desc_len + LEN_W'(2'd3)) & ~LEN_W'(2'd3);
    desc_in.deadline = dm_pk_desc.deadline;
  end

  assign desc_head = desc_mem[desc_rd_ptr];
  assign desc_next_len = desc_mem[desc_rd_ptr+1'b1].len;

  always_ff @(posedge clk) begin
    if (desc_push) begin
      desc_mem[desc_wr_ptr] <= desc_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_ptr <= '0;
      desc_rd_ptr <= '0;
      desc_count  <= '0;
    end else if (clear) begin
      desc_wr_ptr <= '0;
      desc_rd_ptr <= '0;
      desc_count  <= '0;
    end else begin
      if (desc_push) begin
        desc_wr_ptr <= desc_wr_ptr + 1'b1;
      end
      if (desc_pop) begin
        desc_rd_ptr <= desc_rd_ptr + 1'b1;
      end
      desc_count <= desc_count + DESC_CNT_W'(desc_push) - DESC_CNT_W'(desc_pop);
    end
  end

  // FRAME BUILDER STATE
  typedef enum logic [1:0] {
    BLD_IDLE = 2'd0,  // no frame open
    BLD_NEXT = 2'd1,  // frame open, next message header due
    BLD_DATA = 2'd2,  // inside a message's data
    BLD_PAD  = 2'd3   // minimum-size padding due
  } bld_state_e;

  bld_state_e                 bld_state;
  logic       [    LEN_W-1:0] frame_len;  // data field bytes up to the current message
  logic       [MSG_CNT_W-1:0] frame_msgs;
  logic       [          1:0] gap_bytes;  // zero bytes before the next header
  logic       [          5:0] pad_bytes;  // minimum-size padding
  logic                       concat_held;  // C of the message in BLD_DATA
  logic                       frame_vlan;  // tag present in the open frame's header
  logic                       chunk_valid;
  logic                       chunk_accept;
  logic                       bld_step;
  logic                       header_step;
  logic                       tag_room;
  logic                       data_step;

  // CONCATENATION DECISION
  // The next message joins only if its descriptor is already here and the frame stays legal.
  logic       [    LEN_W-1:0] msg_start;
  logic       [    LEN_W-1:0] msg_end;
  logic       [    LEN_W-1:0] next_start;
  logic       [      LEN_W:0] next_end;
  logic                       next_known;
  logic                       next_fits;
  logic                       concat;
  logic       [MSG_CNT_W-1:0] msgs_with_this;

  assign msg_start = (bld_state == BLD_IDLE) ? '0 : frame_len;
  assign msgs_with_this = (bld_state == BLD_IDLE) ? MSG_CNT_W'(1) : frame_msgs + 1'b1;
  assign msg_end = msg_start + desc_head.len;
  assign next_start = msg_start + desc_head.len_aligned;
  assign next_end = (LEN_W + 1)'(next_start) + (LEN_W + 1)'(desc_next_len);
  assign next_known = desc_count >= DESC_CNT_W'(2'd2);
  assign next_fits = (next_end <= (LEN_W + 1)'(regs_eth_cfg.max_data_field))
                     && (msgs_with_this < MSG_CNT_W'(MAX_MSGS_PER_FRAME));
  assign concat = next_known && next_fits;

  // HEADER BYTES
  logic [             8*HDR_BYTES-1:0] msg_hdr;
  logic [8*(ETH_BYTES+VLAN_BYTES)-1:0] eth_hdr;
  logic [                   SEQ_W-1:0] payload_size;

  assign payload_size = SEQ_W'(desc_head.data_bytes) + SEQ_W'(MSG_HDR_BYTES);

  always_comb begin
    msg_hdr = {
      5'b00000,
      desc_head.n_log2,
      desc_head.format,
      desc_head.x,
      desc_head.z,
      desc_head.rfn,
      desc_head.seq[7:0],
      desc_head.seq[15:8],
      2'b00,
      desc_head.flow,
      payload_size[7:0],
      payload_size[15:8],
      desc_head.cw ? regs_eth_cfg.type_cw : regs_eth_cfg.type_iq,
      regs_eth_cfg.revision,
      3'b000,
      concat
    };
  end

  // Byte 0 of the frame sits in bits 7:0, so the MAC addresses go in reversed byte order.
  logic [47:0] dest_mac_bytes;
  logic [47:0] src_mac_bytes;

  assign dest_mac_bytes = {<<8{regs_eth_cfg.dest_mac}};
  assign src_mac_bytes  = {<<8{regs_eth_cfg.src_mac}};

  always_comb begin
    logic [8*ETH_BYTES-1:0] plain;
    plain = {
      regs_eth_cfg.ethertype[7:0], regs_eth_cfg.ethertype[15:8], src_mac_bytes, dest_mac_bytes
    };
    if (regs_eth_cfg.vlan_enable) begin
      eth_hdr = {
        regs_eth_cfg.ethertype[7:0],
        regs_eth_cfg.ethertype[15:8],
        regs_eth_cfg.vlan_tci[7:0],
        regs_eth_cfg.vlan_tci[15:8],
        8'h00,
        8'h81,
        plain[8*12-1:0]
      };
    end else begin
      eth_hdr = (8 * (ETH_BYTES + VLAN_BYTES))'(plain);
    end
  end

  // CHUNK BUILD
  logic [8*CHUNK_BYTES-1:0] chunk_prefix;
  logic [              5:0] prefix_bytes;
  logic [       AXIS_W-1:0] beat_masked;
  logic [       AXIS_W-1:0] beat_mask;
  logic [8*CHUNK_BYTES-1:0] chunk_data_in;
  logic [  CHUNK_CNT_W-1:0] chunk_count_in;
  logic                     chunk_end_in;

  always_comb begin
    for (int unsigned position = 0; position < AXIS_BYTES; position++) begin
      beat_mask[8*position+:8] = {8{6'(position) < dm_pk_data.nbytes}};
    end
  end
  assign beat_masked = dm_pk_data.data & beat_mask;

  always_comb begin
    chunk_prefix = '0;
    prefix_bytes = '0;
    case (bld_state)
      BLD_IDLE: begin
        if (regs_eth_cfg.vlan_enable) begin
          chunk_prefix = (8 * CHUNK_BYTES)'({msg_hdr, eth_hdr});
          prefix_bytes = 6'(ETH_BYTES + VLAN_BYTES + HDR_BYTES);
        end else begin
          chunk_prefix = (8 * CHUNK_BYTES)'({msg_hdr, eth_hdr[8*ETH_BYTES-1:0]});
          prefix_bytes = 6'(ETH_BYTES + HDR_BYTES);
        end
      end
      BLD_NEXT: begin
        chunk_prefix = (8 * CHUNK_BYTES)'(msg_hdr) << {gap_bytes, 3'b000};
        prefix_bytes = 6'(HDR_BYTES) + 6'(gap_bytes);
      end
      BLD_DATA, BLD_PAD: begin
        chunk_prefix = '0;
        prefix_bytes = '0;
      end
      default: begin
        chunk_prefix = '0;
        prefix_bytes = '0;
      end
    endcase
  end

  always_comb begin
    chunk_data_in  = chunk_prefix | ((8 * CHUNK_BYTES)'(beat_masked) << {prefix_bytes, 3'b000});
    chunk_count_in = CHUNK_CNT_W'(prefix_bytes) + CHUNK_CNT_W'(dm_pk_data.nbytes);
    if (bld_state == BLD_PAD) begin
      chunk_data_in  = '0;
      chunk_count_in = CHUNK_CNT_W'(pad_bytes);
    end
  end

  // STEPS
  // A chunk goes into the realigner in the cycle it is built.
  logic             this_concat;  // C of the message the beat belongs to
  logic [LEN_W-1:0] end_len;  // data field bytes if the frame ends after this message
  logic             header_ready;
  logic             data_ready;

  assign header_ready = ((bld_state == BLD_IDLE) || (bld_state == BLD_NEXT)) && (desc_count != '0)
                        && dm_pk_data_valid && tag_room;
  assign data_ready = (bld_state == BLD_DATA) && dm_pk_data_valid;
  assign chunk_valid = !clear && (header_ready || data_ready || (bld_state == BLD_PAD));
  assign header_step = header_ready && chunk_accept;
  assign data_step = data_ready && chunk_accept;
  assign bld_step = chunk_accept;
  assign pk_dm_data_ready = header_step || data_step;
  assign desc_pop = header_step;

  assign this_concat = header_step ? concat : concat_held;
  assign end_len = header_step ? msg_end : frame_len;

  // A frame ends on the last beat of a message without C, unless it still needs padding.
  assign chunk_end_in = (bld_state == BLD_PAD)
                        || (dm_pk_data.last && !this_concat && (end_len >= LEN_W'(MIN_DATA_FIELD)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bld_state   <= BLD_IDLE;
      frame_len   <= '0;
      frame_msgs  <= '0;
      gap_bytes   <= '0;
      pad_bytes   <= '0;
      concat_held <= 1'b0;
      frame_vlan  <= 1'b0;
    end else if (clear) begin
      bld_state   <= BLD_IDLE;
      frame_len   <= '0;
      frame_msgs  <= '0;
      gap_bytes   <= '0;
      pad_bytes   <= '0;
      concat_held <= 1'b0;
      frame_vlan  <= 1'b0;
    end else begin
      // Message start
      if (header_step) begin
        frame_msgs  <= msgs_with_this;
        concat_held <= concat;
        if (bld_state == BLD_IDLE) begin
          frame_vlan <= regs_eth_cfg.vlan_enable;
        end
        if (concat) begin
          frame_len <= next_start;
          gap_bytes <= 2'(desc_head.len_aligned - desc_head.len);
        end else begin
          frame_len <= msg_end;
          gap_bytes <= '0;
        end
      end

      // Builder transitions
      if (header_step || data_step) begin
        if (!dm_pk_data.last) begin
          bld_state <= BLD_DATA;
        end else if (this_concat) begin
          bld_state <= BLD_NEXT;
        end else if (end_len < LEN_W'(MIN_DATA_FIELD)) begin
          bld_state <= BLD_PAD;
          pad_bytes <= 6'(LEN_W'(MIN_DATA_FIELD) - end_len);
        end else begin
          bld_state <= BLD_IDLE;
        end
      end else if (bld_step && (bld_state == BLD_PAD)) begin
        bld_state <= BLD_IDLE;
      end
    end
  end

  // CONTROL-WORD SENT EVENTS
  // IQ messages count SENT when their deadline is judged. Here the flow ID is the port number.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_regs_global_evt <= '0;
    end else begin
      pk_regs_global_evt.valid <= header_step && desc_head.cw;
      pk_regs_global_evt.id    <= gcnt_cw(desc_head.flow[PORT_W-1:0], CW_CNT_SENT);
    end
  end

  // REALIGNER
  logic                      beat_valid;
  logic                      beat_ready;
  logic [        AXIS_W-1:0] beat_data;
  logic [    BEAT_CNT_W-1:0] beat_nbytes;
  logic                      beat_last;
  logic                      realign_empty;
  logic [REALIGN_FILL_W-1:0] realign_fill;

  hfh_ul_packetizer_realign #(
      .CHUNK_BYTES(CHUNK_BYTES)
  ) u_realign (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (clear),
      .bld_rea_chunk_valid (chunk_valid),
      .rea_bld_chunk_ready (chunk_accept),
      .bld_rea_chunk_data  (chunk_data_in),
      .bld_rea_chunk_count (chunk_count_in),
      .bld_rea_chunk_end   (chunk_end_in),
      .rea_fifo_beat_valid (beat_valid),
      .fifo_rea_beat_ready (beat_ready),
      .rea_fifo_beat_data  (beat_data),
      .rea_fifo_beat_nbytes(beat_nbytes),
      .rea_fifo_beat_last  (beat_last),
      .rea_bld_empty       (realign_empty),
      .rea_bld_fill        (realign_fill)
  );

  // FRAME FIFO
  // A frame is released to the MAC only once it is whole, so tvalid never drops inside it.
  // The data RAM holds beat data only. The size of each whole frame's last beat goes
  // to a frame queue, from which the read side rebuilds tlast and tkeep.
  logic [FIFO_PTR_W-1:0] fifo_wr_ptr;
  logic [FIFO_PTR_W-1:0] fifo_rd_ptr;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic [FIFO_CNT_W-1:0] frame_beats;  // beats written of the frame being built
  logic fifo_write;
  logic fifo_read;
  logic [AXIS_W-1:0] fifo_rd_data;
  logic read_pending;
  logic [OUT_CNT_W-1:0] out_count;

  frame_info_t queue_wr_data;
  frame_info_t queue_rd_data;
  logic [QUEUE_PTR_W-1:0] queue_wr_ptr;
  logic [QUEUE_PTR_W-1:0] queue_rd_ptr;
  logic [QUEUE_CNT_W-1:0] queue_count;  // frames stored and not yet read to the end
  logic [QUEUE_CNT_W-1:0] queue_unread;  // frames stored and not yet fetched
  logic queue_push;
  logic queue_direct;
  logic queue_store;
  logic queue_fetch;
  logic head_fill;
  logic fetch_pending;
  frame_info_t head_mem[HEAD_DEPTH];
  logic head_wr_ptr;
  logic head_rd_ptr;
  logic [1:0] head_count;
  frame_info_t head;
  logic [FIFO_PTR_W-1:0] read_beat;  // beat of the head frame read next
  logic read_last;
  logic frame_read;
  logic side_last;
  logic [BEAT_CNT_W-1:0] side_nbytes;
  frame_beat_t read_side;

  assign beat_ready = (fifo_count < FIFO_CNT_W'(FRAME_FIFO_DEPTH))
                      && (queue_count < QUEUE_CNT_W'(FRAME_QUEUE_DEPTH));
  assign fifo_write = beat_valid;
  assign fifo_read = !clear && (head_count != '0)
                     && ((out_count + OUT_CNT_W'(read_pending)) < OUT_CNT_W'(OUT_DEPTH));

  // Beats from 256 up sit in a small register file, because a third row of
  // 128-deep macros would cost twice as much for the few beats above 256.
  localparam int unsigned FIFO_LOW_DEPTH = 256;
  localparam int unsigned FIFO_HIGH_DEPTH = FRAME_FIFO_DEPTH - FIFO_LOW_DEPTH;
  localparam int unsigned FIFO_LOW_W = $clog2(FIFO_LOW_DEPTH);
  localparam int unsigned FIFO_HIGH_W = $clog2(FIFO_HIGH_DEPTH);

  if ((FRAME_FIFO_DEPTH <= FIFO_LOW_DEPTH) || (FIFO_HIGH_DEPTH > 32)) begin : g_fifo_depth_check
    $error("FRAME_FIFO_DEPTH must lie from 257 to 288");
  end

  logic              fifo_rd_high;
  logic              fifo_wr_high;
  logic              fifo_rd_high_q;  // part that the last read went to
  logic [AXIS_W-1:0] fifo_low_data;
  logic [AXIS_W-1:0] fifo_high_data;

  assign fifo_rd_high = (fifo_rd_ptr >= FIFO_PTR_W'(FIFO_LOW_DEPTH));
  assign fifo_wr_high = (fifo_wr_ptr >= FIFO_PTR_W'(FIFO_LOW_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_high_q <= 1'b0;
    end else if (fifo_read) begin
      fifo_rd_high_q <= fifo_rd_high;
    end
  end

  hfh_ram_1r1w #(
      .WIDTH(AXIS_W),
      .DEPTH(FIFO_LOW_DEPTH)
  ) u_frame_fifo_low (
      .clk    (clk),
      .rd_req (fifo_read && !fifo_rd_high),
      .rd_addr(FIFO_LOW_W'(fifo_rd_ptr)),
      .rd_data(fifo_low_data),
      .wr_req (fifo_write && !fifo_wr_high),
      .wr_addr(FIFO_LOW_W'(fifo_wr_ptr)),
      .wr_data(beat_data)
  );

  hfh_ram_1r1w #(
      .WIDTH(AXIS_W),
      .DEPTH(FIFO_HIGH_DEPTH),
      .MACRO(1'b1)
  ) u_frame_fifo_high (
      .clk    (clk),
      .rd_req (fifo_read && fifo_rd_high),
      .rd_addr(FIFO_HIGH_W'(fifo_rd_ptr)),
      .rd_data(fifo_high_data),
      .wr_req (fifo_write && fifo_wr_high),
      .wr_addr(FIFO_HIGH_W'(fifo_wr_ptr)),
      .wr_data(beat_data)
  );

  assign fifo_rd_data = fifo_rd_high_q ? fifo_high_data : fifo_low_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr  <= '0;
      fifo_rd_ptr  <= '0;
      fifo_count   <= '0;
      frame_beats  <= '0;
      read_pending <= 1'b0;
    end else if (clear) begin
      fifo_wr_ptr  <= '0;
      fifo_rd_ptr  <= '0;
      fifo_count   <= '0;
      frame_beats  <= '0;
      read_pending <= 1'b0;
    end else begin
      if (fifo_write) begin
        fifo_wr_ptr <= (fifo_wr_ptr == FIFO_PTR_W'(FRAME_FIFO_DEPTH - 1)) ? '0 : fifo_wr_ptr + 1'b1;
        frame_beats <= beat_last ? '0 : frame_beats + 1'b1;
      end
      if (fifo_read) begin
        fifo_rd_ptr <= (fifo_rd_ptr == FIFO_PTR_W'(FRAME_FIFO_DEPTH - 1)) ? '0 : fifo_rd_ptr + 1'b1;
      end
      fifo_count   <= fifo_count + FIFO_CNT_W'(fifo_write) - FIFO_CNT_W'(fifo_read);
      read_pending <= fifo_read;
    end
  end

  // FRAME QUEUE
  // Whole frames wait in a small RAM, and the next two are held in flops, so that
  // the next frame can start in the cycle after tlast. A frame goes straight to the
  // flops when none waits in the RAM, to avoid two cycles of RAM latency.
  assign queue_push = fifo_write && beat_last;
  assign queue_direct = queue_push && (queue_unread == '0) && !fetch_pending
                        && ((head_count < 2'(HEAD_DEPTH)) || frame_read);
  assign queue_store = queue_push && !queue_direct;
  assign head_fill = fetch_pending || queue_direct;
  assign queue_wr_data = '{last_beat: FIFO_PTR_W'(frame_beats), last_nbytes: beat_nbytes};
  assign queue_fetch = !clear && (queue_unread != '0)
                       && ((head_count + 2'(fetch_pending)) < (2'(HEAD_DEPTH) + 2'(frame_read)));
  assign head = head_mem[head_rd_ptr];
  assign read_last = (read_beat == head.last_beat);
  assign frame_read = fifo_read && read_last;

  hfh_ram_1r1w #(
      .WIDTH($bits(frame_info_t)),
      .DEPTH(FRAME_QUEUE_DEPTH),
      .MACRO(1'b1)
  ) u_frame_queue (
      .clk    (clk),
      .rd_req (queue_fetch),
      .rd_addr(queue_rd_ptr),
      .rd_data(queue_rd_data),
      .wr_req (queue_store),
      .wr_addr(queue_wr_ptr),
      .wr_data(queue_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr  <= '0;
      queue_rd_ptr  <= '0;
      queue_count   <= '0;
      queue_unread  <= '0;
      fetch_pending <= 1'b0;
      head_wr_ptr   <= 1'b0;
      head_rd_ptr   <= 1'b0;
      head_count    <= '0;
      read_beat     <= '0;
    end else if (clear) begin
      queue_wr_ptr  <= '0;
      queue_rd_ptr  <= '0;
      queue_count   <= '0;
      queue_unread  <= '0;
      fetch_pending <= 1'b0;
      head_wr_ptr   <= 1'b0;
      head_rd_ptr   <= 1'b0;
      head_count    <= '0;
      read_beat     <= '0;
    end else begin
      if (queue_store) begin
        queue_wr_ptr <= queue_wr_ptr + 1'b1;
      end
      if (queue_fetch) begin
        queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
      queue_count   <= queue_count + QUEUE_CNT_W'(queue_push) - QUEUE_CNT_W'(frame_read);
      queue_unread  <= queue_unread + QUEUE_CNT_W'(queue_store) - QUEUE_CNT_W'(queue_fetch);
      fetch_pending <= queue_fetch;

      if (head_fill) begin
        head_wr_ptr <= !head_wr_ptr;
      end
      if (frame_read) begin
        head_rd_ptr <= !head_rd_ptr;
      end
      head_count <= head_count + 2'(head_fill) - 2'(frame_read);

      if (fifo_read) begin
        read_beat <= read_last ? '0 : read_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_fill) begin
      head_mem[head_wr_ptr] <= fetch_pending ? queue_rd_data : queue_wr_data;
    end
    if (fifo_read) begin
      side_last   <= read_last;
      side_nbytes <= read_last ? head.last_nbytes : BEAT_CNT_W'(AXIS_BYTES);
    end
  end

  assign read_side = '{data: fifo_rd_data, nbytes: side_nbytes, last: side_last};

  // OUTPUT BUFFER
  frame_beat_t       out_mem    [OUT_DEPTH];
  logic        [1:0] out_wr_ptr;
  logic        [1:0] out_rd_ptr;
  logic              out_pop;
  frame_beat_t       out_head;

  assign out_head = out_mem[out_rd_ptr];
  assign hfh_mac_tx_tvalid = (out_count != '0);
  assign hfh_mac_tx_tdata = out_head.data;
  always_comb begin
    for (int unsigned position = 0; position < AXIS_KEEP_W; position++) begin
      hfh_mac_tx_tkeep[position] = BEAT_CNT_W'(position) < out_head.nbytes;
    end
  end
  assign hfh_mac_tx_tlast = out_head.last;
  assign out_pop = hfh_mac_tx_tvalid && mac_hfh_tx_tready;

  always_ff @(posedge clk) begin
    if (read_pending) begin
      out_mem[out_wr_ptr] <= read_side;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr <= '0;
      out_rd_ptr <= '0;
      out_count  <= '0;
    end else if (clear) begin
      out_wr_ptr <= '0;
      out_rd_ptr <= '0;
      out_count  <= '0;
    end else begin
      if (read_pending) begin
        out_wr_ptr <= (out_wr_ptr == 2'(OUT_DEPTH - 1)) ? '0 : out_wr_ptr + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr <= (out_rd_ptr == 2'(OUT_DEPTH - 1)) ? '0 : out_rd_ptr + 1'b1;
      end
      out_count <= out_count + OUT_CNT_W'(read_pending) - OUT_CNT_W'(out_pop);
    end
  end

  // LINE ROOM
  // Beats not yet taken by the MAC, with the bytes still in the realigner rounded up to whole
  // beats, and those the compressor can still make. It is not registered, so the
  // last beat of a message is counted in the cycle after the demapper hands it over.
  logic [ASSEMBLY_W-1:0] assembly_bytes;
  logic [    HELD_W-1:0] held_beats;

  assign assembly_bytes = ASSEMBLY_W'(realign_fill) + ASSEMBLY_W'(AXIS_BYTES - 1);
  assign held_beats = HELD_W'(fifo_count) + HELD_W'(read_pending) + HELD_W'(out_count)
                      + HELD_W'(assembly_bytes >> BEAT_SHIFT) + HELD_W'(cp_pk_held_beats);
  assign pk_sch_room = (held_beats < HELD_W'(ROOM_BEATS));

  // DEADLINE CHECK
  // Every IQ message leaves a tag with its flow, its deadline and the stream beat that carries
  // its first byte, and the tag is judged once the MAC has taken that beat and the counters have
  // room, which counts SENT and, if late, DEADLINE. Frames start on a new beat, so the builder
  // knows each header's beat from the frames before it.
  localparam int unsigned STREAM_W = FIFO_CNT_W;  // beats ahead of the MAC stay below 512
  localparam int unsigned TAG_PTR_W = unsigned'($clog2(TAG_DEPTH));
  localparam int unsigned TAG_CNT_W = TAG_PTR_W + 1;

  typedef struct packed {
    logic [FLOW_W-1:0]    flow;
    logic [UL_TICK_W-1:0] deadline;
    logic [STREAM_W-1:0]  beat;
  } tag_t;

  logic [ STREAM_W-1:0] frame_base;  // stream beat of the open frame's first byte
  logic [ STREAM_W-1:0] sent_beats;  // beats taken by the MAC
  logic                 eth_vlan;
  logic [    LEN_W-1:0] eth_bytes;
  logic [    LEN_W-1:0] header_offset;
  logic [    LEN_W-1:0] close_bytes;
  logic                 frame_close;
  logic                 tag_write;
  tag_t                 tag_in;
  logic [TAG_PTR_W-1:0] tag_wr_ptr;
  logic [TAG_PTR_W-1:0] tag_rd_ptr;
  logic [TAG_CNT_W-1:0] tag_count;  // written and not yet judged
  logic [TAG_CNT_W-1:0] tag_stored;  // written and not yet read
  logic                 tag_read;
  logic                 tag_read_q;
  tag_t                 tag_rd_data;
  tag_t                 tag_buf_q                                                 [2];
  logic [          1:0] tag_buf_count;
  logic                 tag_due;
  logic                 tag_pop;
  logic [ STREAM_W-1:0] tag_age;

  assign tag_room = (tag_count < TAG_CNT_W'(TAG_DEPTH));
  // Header offsets and the frame end take the VLAN setting of the frame's own Ethernet header,
  // because a write can come before the frame closes.
  assign eth_vlan = (bld_state == BLD_IDLE) ? regs_eth_cfg.vlan_enable : frame_vlan;
  assign eth_bytes = eth_vlan ? LEN_W'(ETH_BYTES + VLAN_BYTES) : LEN_W'(ETH_BYTES);
  assign header_offset = eth_bytes + msg_start;
  assign frame_close = bld_step && chunk_end_in;
  assign close_bytes = eth_bytes + ((bld_state == BLD_PAD) ? LEN_W'(MIN_DATA_FIELD) : end_len);
  assign tag_write = header_step && !desc_head.cw;
  assign tag_in = '{
          flow : desc_head.flow,
          deadline: desc_head.deadline,
          beat: frame_base + STREAM_W'(header_offset >> BEAT_SHIFT)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_base <= '0;
      sent_beats <= '0;
    end else if (clear) begin
      frame_base <= '0;
      sent_beats <= '0;
    end else begin
      if (frame_close) begin
        frame_base <= frame_base + STREAM_W'((close_bytes + LEN_W'(AXIS_BYTES - 1)) >> BEAT_SHIFT);
      end
      if (out_pop) begin
        sent_beats <= sent_beats + 1'b1;
      end
    end
  end

  hfh_ram_1r1w #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAG_DEPTH),
      .MACRO(1'b1)
  ) u_tag_ram (
      .clk    (clk),
      .rd_req (tag_read),
      .rd_addr(tag_rd_ptr),
      .rd_data(tag_rd_data),
      .wr_req (tag_write),
      .wr_addr(tag_wr_ptr),
      .wr_data(tag_in)
  );

  // Two tags wait in flops ahead of the RAM, so one can be judged in every cycle
  assign tag_read = !clear && (tag_stored != '0)
                    && ((3'(tag_buf_count) + 3'(tag_read_q) - 3'(tag_pop)) < 3'd2);
  assign tag_age = sent_beats - tag_buf_q[0].beat;
  assign tag_due = (tag_buf_count != '0) && (tag_age != '0) && !tag_age[STREAM_W-1];
  assign tag_pop = !clear && tag_due && regs_pk_evt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr_ptr    <= '0;
      tag_rd_ptr    <= '0;
      tag_count     <= '0;
      tag_stored    <= '0;
      tag_read_q    <= 1'b0;
      tag_buf_count <= '0;
    end else if (clear) begin
      tag_wr_ptr    <= '0;
      tag_rd_ptr    <= '0;
      tag_count     <= '0;
      tag_stored    <= '0;
      tag_read_q    <= 1'b0;
      tag_buf_count <= '0;
    end else begin
      tag_wr_ptr    <= tag_wr_ptr + TAG_PTR_W'(tag_write);
      tag_rd_ptr    <= tag_rd_ptr + TAG_PTR_W'(tag_read);
      tag_count     <= tag_count + TAG_CNT_W'(tag_write) - TAG_CNT_W'(tag_pop);
      tag_stored    <= tag_stored + TAG_CNT_W'(tag_write) - TAG_CNT_W'(tag_read);
      tag_read_q    <= tag_read;
      tag_buf_count <= tag_buf_count + 2'(tag_read_q) - 2'(tag_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_pop) begin
      tag_buf_q[0] <= (tag_buf_count == 2'd2) ? tag_buf_q[1] : tag_rd_data;
    end else if (tag_read_q && (tag_buf_count == '0)) begin
      tag_buf_q[0] <= tag_rd_data;
    end
    if (tag_read_q && (tag_buf_count == (tag_pop ? 2'd2 : 2'd1))) begin
      tag_buf_q[1] <= tag_rd_data;
    end
  end

  // TICK OF EACH BEAT
  // Tags wait while the counters have no room, which register reads of their RAM cause in at most
  // one cycle in five, so a tag can wait up to 161 cycles after its beat is taken. The beats taken
  // since each of the last four tick changes are counted, held at 511. The tick only steps by
  // one, so the tick of a tag's beat is the current one less the changes that came after the beat.
  // BF starts on schedule make at most two changes in the longest wait, and every resynchronizing
  // pulse adds one, so the history is exact while no more than two pulses fall within 161 cycles.
  localparam int unsigned TICK_HISTORY = 4;
  localparam int unsigned SINCE_W = STREAM_W - 1;
  localparam int unsigned BACK_W = unsigned'($clog2(TICK_HISTORY + 1));

  logic [UL_TICK_W-1:0] tick_now_q;
  logic [SINCE_W-1:0] tick_since_q[TICK_HISTORY];  // newest change first
  logic tick_change;
  logic [BACK_W-1:0] tag_back;  // tick changes after the tag's beat
  logic [UL_TICK_W-1:0] tag_slack;
  logic tag_late;

  assign tick_change = (sch_pk_tick != tick_now_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_now_q <= '0;
    end else if (clear || tick_change) begin
      tick_now_q <= sch_pk_tick;
    end
  end

  // A beat taken in the cycle of a change is the first of the new tick
  for (genvar change = 0; change < TICK_HISTORY; change++) begin : g_tick_since
    logic [SINCE_W-1:0] since_next;

    if (change == 0) begin : g_newest
      assign since_next = tick_change ? '0 : tick_since_q[0];
    end else begin : g_older
      assign since_next = tick_change ? tick_since_q[change-1] : tick_since_q[change];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tick_since_q[change] <= '1;
      end else if (clear) begin
        tick_since_q[change] <= '1;
      end else if (tick_change || out_pop) begin
        tick_since_q[change] <= (out_pop && (since_next != '1)) ? since_next + 1'b1 : since_next;
      end
    end
  end

  // A due tag's age (beats taken since its beat, counting it) is 1 to 511, so it lies behind
  // every change that has counted fewer beats.
  always_comb begin
    tag_back = '0;
    for (int unsigned change = 0; change < TICK_HISTORY; change++) begin
      if (tag_age > STREAM_W'(tick_since_q[change])) begin
        tag_back = tag_back + 1'b1;
      end
    end
  end

  // Late when the tick of the beat, the current one less tag_back, is past the deadline
  assign tag_slack = tick_now_q - tag_buf_q[0].deadline;
  assign tag_late  = !tag_slack[UL_TICK_W-1] && (tag_slack > UL_TICK_W'(tag_back));

  // COUNTER EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_regs_evt          <= '0;
      pk_regs_deadline_evt <= '0;
    end else begin
      pk_regs_evt.valid          <= tag_pop;
      pk_regs_evt.id             <= CNT_UL_SENT;
      pk_regs_evt.flow           <= tag_buf_q[0].flow;
      pk_regs_deadline_evt.valid <= tag_pop && tag_late;
      pk_regs_deadline_evt.id    <= CNT_UL_DEADLINE;
      pk_regs_deadline_evt.flow  <= tag_buf_q[0].flow;
    end
  end

  // IDLE
  assign pk_regs_idle = (bld_state == BLD_IDLE) && (desc_count == '0)
                        && realign_empty && (fifo_count == '0) && !read_pending
                        && (out_count == '0) && (queue_count == '0) && (tag_count == '0);

endmodule
