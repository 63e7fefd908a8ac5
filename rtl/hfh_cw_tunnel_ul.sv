// Uplink half of the control-word tunnel, staging each port's tunneled words by hyperframe quarter.
module hfh_cw_tunnel_ul
  import hfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    /* verilator lint_off UNUSEDSIGNAL */  // the sequence window is for the downlink
    input hfh_cw_cfg_t   [NUM_PORTS-1:0] regs_cw_cfg,
    input hfh_port_cfg_t [NUM_PORTS-1:0] regs_port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          regs_ul_stop,
    input logic                          regs_ul_clear,

    // FRAMERS
    input logic            [NUM_PORTS-1:0] fr_tn_cw_valid,
    input hfh_cw_word_t    [NUM_PORTS-1:0] fr_tn_cw,
    input logic            [NUM_PORTS-1:0] fr_sch_bf_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // ring position fields are for the scheduler
    input hfh_ul_bf_done_t [NUM_PORTS-1:0] fr_sch_bf_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // SCHEDULER
    output logic         [NUM_PORTS-1:0] tn_sch_cw_due,
    output hfh_ul_pick_t [NUM_PORTS-1:0] tn_sch_cw_pick,
    input  logic         [NUM_PORTS-1:0] sch_tn_cw_taken,

    // DEMAPPER
    input  logic                       dm_tn_rd_valid,
    output logic                       tn_dm_rd_ready,
    input  logic          [PORT_W-1:0] dm_tn_rd_port,
    output logic                       tn_dm_data_valid,
    input  logic                       dm_tn_data_ready,
    output hfh_msg_beat_t              tn_dm_data,

    // EVENTS
    output hfh_global_evt_t [1:0] tn_regs_ul_evt
);

  localparam int unsigned NUM_BUFFERS = 2;  // per port
  localparam int unsigned XS_W = 2;
  localparam int unsigned NS_W = 6;
  localparam int unsigned WORD_IDX_W = 6;
  localparam int unsigned RAM_ADDR_W = 7;  // buffer and word
  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned PENDING_W = 2;
  localparam int unsigned DATA_BYTES_W = 10;  // 63 words of 16 bytes at most

  typedef enum logic [1:0] {
    BUF_FREE    = 2'd0,
    BUF_COLLECT = 2'd1,
    BUF_DUE     = 2'd2,
    BUF_PICKED  = 2'd3
  } buffer_state_e;

  typedef struct packed {
    logic [RFN_LOW_W-1:0] rfn;
    logic [Z_W-1:0]       z;
    logic [XS_W-1:0]      xs;
  } quarter_info_t;

  logic [NUM_PORTS-1:0] port_on;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_on[port] = regs_cw_cfg[port].active && !regs_ul_clear;
    end
  end

  // SELECTION SIZE
  // The selection cannot change while a port is enabled, so one shared count visits the ports in
  // turn, a tree in one cycle and the byte count in the next. The result is frozen while a port
  // is off and while a message picked before it went off is unread. A port's messages are not
  // offered before its result has been taken with the current selection.
  logic [       PORT_W-1:0]                    size_port_q;
  logic [       PORT_W-1:0]                    size_result_port_q;
  logic                                        size_valid_q;
  logic [   WORD_IDX_W-1:0]                    size_count_q;
  logic [CW_BYTE_CNT_W-1:0]                    size_word_bytes_q;
  logic [   WORD_IDX_W-1:0]                    size_count;
  logic [    NUM_PORTS-1:0][   WORD_IDX_W-1:0] words_q;  // S
  logic [    NUM_PORTS-1:0][CW_BYTE_CNT_W-1:0] word_bytes_q;  // t
  logic [    NUM_PORTS-1:0][ DATA_BYTES_W-1:0] data_bytes_q;  // S * t
  logic [    NUM_PORTS-1:0]                    size_fresh_q;
  logic [    NUM_PORTS-1:0]                    size_update;
  logic [    NUM_PORTS-1:0][  NUM_BUFFERS-1:0] held_q;  // picked before the port went off

  function automatic logic [3:0] count_byte(input logic [7:0] bits);
    logic [1:0] pair[4];
    logic [2:0] half[2];
    for (int unsigned i = 0; i < 4; i++) begin
      pair[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    half[0] = 3'(pair[0]) + 3'(pair[1]);
    half[1] = 3'(pair[2]) + 3'(pair[3]);
    return 4'(half[0]) + 4'(half[1]);
  endfunction

  always_comb begin
    logic [CW_NS_COUNT-1:0] select;
    logic [3:0] byte_count[8];
    logic [4:0] pair_count[4];
    logic [5:0] quad_count[2];
    select = regs_cw_cfg[size_port_q].ns_select;
    for (int unsigned i = 0; i < 8; i++) begin
      byte_count[i] = count_byte(select[8*i+:8]);
    end
    for (int unsigned i = 0; i < 4; i++) begin
      pair_count[i] = 5'(byte_count[2*i]) + 5'(byte_count[2*i+1]);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      quad_count[i] = 6'(pair_count[2*i]) + 6'(pair_count[2*i+1]);
    end
    // Bit 0 of the selection is never set, so the total stays below 64
    size_count = WORD_IDX_W'(quad_count[0]) + WORD_IDX_W'(quad_count[1]);
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      size_update[port] = size_valid_q && (size_result_port_q == PORT_W'(port)) && port_on[port]
                          && (held_q[port] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_fresh_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (!port_on[port]) begin
          size_fresh_q[port] <= 1'b0;
        end else if (size_update[port]) begin
          size_fresh_q[port] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_port_q        <= '0;
      size_result_port_q <= '0;
      size_valid_q       <= 1'b0;
      size_count_q       <= '0;
      size_word_bytes_q  <= '0;
      words_q            <= '0;
      word_bytes_q       <= '0;
      data_bytes_q       <= '0;
    end else begin
      size_port_q        <= size_port_q + PORT_W'('d1);
      size_result_port_q <= size_port_q;
      size_valid_q       <= port_on[size_port_q];
      size_count_q       <= size_count;
      size_word_bytes_q  <= option_tcw_bytes(regs_port_cfg[size_port_q].option);
      if (size_update[size_result_port_q]) begin
        words_q[size_result_port_q] <= size_count_q;
        word_bytes_q[size_result_port_q] <= size_word_bytes_q;
        data_bytes_q[size_result_port_q] <= DATA_BYTES_W'(size_count_q)
            * DATA_BYTES_W'(size_word_bytes_q);
      end
    end
  end

  // BUFFER STATE
  buffer_state_e [NUM_PORTS-1:0][NUM_BUFFERS-1:0] state_q;
  buffer_state_e [NUM_PORTS-1:0][NUM_BUFFERS-1:0] state_taken;
  buffer_state_e [NUM_PORTS-1:0][NUM_BUFFERS-1:0] state_next;
  quarter_info_t [NUM_PORTS-1:0][NUM_BUFFERS-1:0] info_q;
  logic          [NUM_PORTS-1:0]                  newest_q;  // buffer staged last
  logic          [NUM_PORTS-1:0][      SEQ_W-1:0] seq_q;

  // WORD PATH STATE
  logic          [NUM_PORTS-1:0]                  wp_active_q;
  logic          [NUM_PORTS-1:0]                  wp_staged_q;  // the quarter has a buffer
  logic          [NUM_PORTS-1:0]                  wp_buffer_q;
  logic          [NUM_PORTS-1:0][        Z_W-1:0] wp_z_q;
  logic          [NUM_PORTS-1:0][       XS_W-1:0] wp_xs_q;
  logic          [NUM_PORTS-1:0][       NS_W-1:0] wp_ns_q;  // next Ns expected
  logic          [NUM_PORTS-1:0][ WORD_IDX_W-1:0] wp_index_q;

  // STATUS PATH STATE
  logic          [NUM_PORTS-1:0]                  sp_active_q;
  logic          [NUM_PORTS-1:0]                  sp_staged_q;
  logic          [NUM_PORTS-1:0]                  sp_buffer_q;
  logic          [NUM_PORTS-1:0]                  sp_bad_q;
  logic          [NUM_PORTS-1:0][        Z_W-1:0] sp_z_q;
  logic          [NUM_PORTS-1:0][       XS_W-1:0] sp_xs_q;
  logic          [NUM_PORTS-1:0][       NS_W-1:0] sp_ns_q;

  // PICK
  // Due drops for a cycle when a new quarter drops the message on offer, so the pick never
  // changes while due is high.
  logic          [NUM_PORTS-1:0]                  due_gap_q;
  logic          [NUM_PORTS-1:0]                  pick_buffer;
  logic          [NUM_PORTS-1:0]                  read_buffer;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      logic due0;
      logic due1;
      logic picked0;
      logic picked1;
      due0                            = (state_q[port][0] == BUF_DUE);
      due1                            = (state_q[port][1] == BUF_DUE);
      picked0                         = (state_q[port][0] == BUF_PICKED);
      picked1                         = (state_q[port][1] == BUF_PICKED);

      // The older message goes first, and it is the one in the buffer not staged last
      pick_buffer[port]               = (due0 && due1) ? !newest_q[port] : due1;
      read_buffer[port]               = (picked0 && picked1) ? !newest_q[port] : picked1;
      tn_sch_cw_due[port]             = (due0 || due1) && !due_gap_q[port] && size_fresh_q[port];

      tn_sch_cw_pick[port]            = '0;
      tn_sch_cw_pick[port].flow       = FLOW_W'(port);
      tn_sch_cw_pick[port].cw         = 1'b1;
      tn_sch_cw_pick[port].port       = PORT_W'(port);
      tn_sch_cw_pick[port].seq        = seq_q[port];
      tn_sch_cw_pick[port].rfn        = info_q[port][pick_buffer[port]].rfn;
      tn_sch_cw_pick[port].z          = info_q[port][pick_buffer[port]].z;
      tn_sch_cw_pick[port].x          = {info_q[port][pick_buffer[port]].xs, NS_W'('d0)};
      tn_sch_cw_pick[port].data_bytes = MSG_BYTE_W'(data_bytes_q[port]);
      tn_sch_cw_pick[port].width      = word_bytes_q[port];
      tn_sch_cw_pick[port].n_log2     = NLOG_W'(CW_NLOG2);
    end
  end

  // A pick in this cycle counts before a quarter that begins in it, and a word path cut frees
  // its buffer for that quarter.
  logic [NUM_PORTS-1:0] wp_continue;
  logic [NUM_PORTS-1:0] wp_cut;
  logic [NUM_PORTS-1:0] wp_begin;
  logic [NUM_PORTS-1:0] wp_write;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      wp_continue[port] = wp_active_q[port]
                          && (fr_tn_cw[port].z == wp_z_q[port])
                          && (fr_tn_cw[port].x == {wp_xs_q[port], wp_ns_q[port]});
      wp_cut[port] = fr_tn_cw_valid[port] && wp_active_q[port] && !wp_continue[port];
      wp_begin[port] = fr_tn_cw_valid[port] && port_on[port]
                       && (fr_tn_cw[port].x[NS_W-1:0] == '0)
                       && regs_cw_cfg[port].xs_select[fr_tn_cw[port].x[X_W-1:NS_W]];
      wp_write[port] = fr_tn_cw_valid[port] && port_on[port] && wp_continue[port]
                       && wp_staged_q[port]
                       && regs_cw_cfg[port].ns_select[fr_tn_cw[port].x[NS_W-1:0]];
    end
  end

  always_comb begin
    state_taken = state_q;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (sch_tn_cw_taken[port]) begin
        state_taken[port][pick_buffer[port]] = BUF_PICKED;
      end
      if (wp_cut[port] && wp_staged_q[port]) begin
        state_taken[port][wp_buffer_q[port]] = BUF_FREE;
      end
    end
  end

  // STAGING CHOICE
  // A beginning quarter takes a free buffer, or else the older message's buffer when that
  // message is still waiting for its pick. An older message picked but not yet read leaves the
  // new quarter without a buffer, and it is counted dropped once complete.
  logic [NUM_PORTS-1:0] stage_ok;
  logic [NUM_PORTS-1:0] stage_buffer;
  logic [NUM_PORTS-1:0] stage_drops_older;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      logic older;
      older = !newest_q[port];
      stage_ok[port] = 1'b1;
      stage_buffer[port] = older;
      stage_drops_older[port] = 1'b0;
      if (state_taken[port][older] == BUF_FREE) begin
        stage_buffer[port] = older;
      end else if (state_taken[port][!older] == BUF_FREE) begin
        stage_buffer[port] = !older;
      end else if (state_taken[port][older] == BUF_DUE) begin
        stage_drops_older[port] = 1'b1;
      end else begin
        stage_ok[port] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_active_q <= '0;
      wp_staged_q <= '0;
      wp_buffer_q <= '0;
      wp_z_q      <= '0;
      wp_xs_q     <= '0;
      wp_ns_q     <= '0;
      wp_index_q  <= '0;
      newest_q    <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        // The newest buffer is kept across a port off, because it orders the reads of held
        // messages.
        if (!port_on[port]) begin
          wp_active_q[port] <= 1'b0;
        end else if (wp_begin[port]) begin
          wp_active_q[port] <= 1'b1;
          wp_staged_q[port] <= stage_ok[port];
          wp_buffer_q[port] <= stage_buffer[port];
          wp_z_q[port]      <= fr_tn_cw[port].z;
          wp_xs_q[port]     <= fr_tn_cw[port].x[X_W-1:NS_W];
          wp_ns_q[port]     <= NS_W'('d1);
          wp_index_q[port]  <= '0;
          if (stage_ok[port]) begin
            newest_q[port] <= stage_buffer[port];
          end
        end else if (wp_continue[port] && fr_tn_cw_valid[port]) begin
          wp_ns_q[port] <= wp_ns_q[port] + NS_W'('d1);
          if (wp_write[port]) begin
            wp_index_q[port] <= wp_index_q[port] + WORD_IDX_W'('d1);
          end
          if (wp_ns_q[port] == NS_W'(CW_NS_COUNT - 1)) begin
            wp_active_q[port] <= 1'b0;
          end
        end else if (wp_cut[port]) begin
          wp_active_q[port] <= 1'b0;
        end
      end
    end
  end

  // STATUS PATH
  // Goodness and completeness come from the framer's BF done reports, which follow the words in
  // the same BF order. A quarter is tracked only when the word path began it.
  logic [NUM_PORTS-1:0] sp_continue;
  logic [NUM_PORTS-1:0] sp_begin;
  logic [NUM_PORTS-1:0] sp_complete;
  logic [NUM_PORTS-1:0] sp_good_end;
  logic [NUM_PORTS-1:0] sp_drop;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      sp_continue[port] = fr_sch_bf_done_valid[port] && sp_active_q[port]
                          && (fr_sch_bf_done[port].z == sp_z_q[port])
                          && (fr_sch_bf_done[port].x == {sp_xs_q[port], sp_ns_q[port]});
      sp_begin[port] = fr_sch_bf_done_valid[port] && port_on[port]
                       && (fr_sch_bf_done[port].x[NS_W-1:0] == '0)
                       && wp_active_q[port]
                       && (wp_z_q[port] == fr_sch_bf_done[port].z)
                       && (wp_xs_q[port] == fr_sch_bf_done[port].x[X_W-1:NS_W]);
      sp_complete[port] = port_on[port] && sp_continue[port]
                          && (sp_ns_q[port] == NS_W'(CW_NS_COUNT - 1));
      sp_good_end[port] = sp_complete[port] && sp_staged_q[port] && !sp_bad_q[port]
                          && fr_sch_bf_done[port].good;
      sp_drop[port] = sp_complete[port] && !sp_good_end[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_active_q <= '0;
      sp_staged_q <= '0;
      sp_buffer_q <= '0;
      sp_bad_q    <= '0;
      sp_z_q      <= '0;
      sp_xs_q     <= '0;
      sp_ns_q     <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (!port_on[port]) begin
          sp_active_q[port] <= 1'b0;
        end else if (sp_begin[port]) begin
          sp_active_q[port] <= 1'b1;
          sp_staged_q[port] <= wp_staged_q[port];
          sp_buffer_q[port] <= wp_buffer_q[port];
          sp_bad_q[port]    <= !fr_sch_bf_done[port].good;
          sp_z_q[port]      <= fr_sch_bf_done[port].z;
          sp_xs_q[port]     <= fr_sch_bf_done[port].x[X_W-1:NS_W];
          sp_ns_q[port]     <= NS_W'('d1);
        end else if (sp_continue[port]) begin
          sp_ns_q[port]  <= sp_ns_q[port] + NS_W'('d1);
          sp_bad_q[port] <= sp_bad_q[port] || !fr_sch_bf_done[port].good;
          if (sp_complete[port]) begin
            sp_active_q[port] <= 1'b0;
          end
        end else if (fr_sch_bf_done_valid[port]) begin
          sp_active_q[port] <= 1'b0;
        end
      end
    end
  end

  // READ REQUESTS
  logic                                 reader_busy;
  logic                                 reader_start;
  logic                                 reader_finish;
  logic [    PORT_W-1:0]                reader_finish_port;
  logic                                 reader_finish_buffer;
  logic                                 ram_rd_req;
  logic [RAM_ADDR_W-1:0]                ram_rd_addr;
  logic [    PORT_W-1:0]                ram_rd_port;
  logic [ NUM_PORTS-1:0][CW_WORD_W-1:0] ram_rd_data;

  assign tn_dm_rd_ready = !reader_busy && !regs_ul_clear;
  assign reader_start   = dm_tn_rd_valid && tn_dm_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_gap_q <= '0;
    end else begin
      due_gap_q <= wp_begin & stage_drops_older;
    end
  end

  // BUFFER UPDATE
  always_comb begin
    state_next = state_taken;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (sp_complete[port] && sp_staged_q[port]) begin
        state_next[port][sp_buffer_q[port]] = sp_good_end[port] ? BUF_DUE : BUF_FREE;
      end
      if (reader_finish && (reader_finish_port == PORT_W'(port))
          && (state_taken[port][reader_finish_buffer] == BUF_PICKED)) begin
        state_next[port][reader_finish_buffer] = BUF_FREE;
      end
      if (wp_begin[port] && stage_ok[port]) begin
        state_next[port][stage_buffer[port]] = BUF_COLLECT;
      end
      // A picked message is always sent, so it keeps its buffer when the port goes off
      if (!port_on[port]) begin
        for (int unsigned buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
          if (regs_ul_clear || (state_taken[port][buffer] != BUF_PICKED)) begin
            state_next[port][buffer] = BUF_FREE;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
          if (state_next[port][buffer] != BUF_PICKED) begin
            held_q[port][buffer] <= 1'b0;
          end else if (!port_on[port]) begin
            held_q[port][buffer] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
          state_q[port][buffer] <= BUF_FREE;
        end
      end
      seq_q <= '0;
    end else begin
      state_q <= state_next;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (!port_on[port]) begin
          seq_q[port] <= '0;
        end else if (sch_tn_cw_taken[port]) begin
          seq_q[port] <= seq_q[port] + SEQ_W'('d1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (wp_begin[port] && stage_ok[port]) begin
          info_q[port][stage_buffer[port]].z  <= fr_tn_cw[port].z;
          info_q[port][stage_buffer[port]].xs <= fr_tn_cw[port].x[X_W-1:NS_W];
        end
        if (sp_begin[port] && wp_staged_q[port]) begin
          info_q[port][wp_buffer_q[port]].rfn <= fr_sch_bf_done[port].rfn;
        end
      end
    end
  end

  // STAGING RAMS
  // One RAM per port takes that port's word in the cycle the framer offers it, so words of
  // coinciding BFs need no queue.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ram
    localparam int unsigned PORT_ID = port;

    hfh_ram_1r1w #(
        .WIDTH(CW_WORD_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk    (clk),
        .rd_req (ram_rd_req && (ram_rd_port == PORT_W'(PORT_ID))),
        .rd_addr(ram_rd_addr),
        .rd_data(ram_rd_data[port]),
        .wr_req (wp_write[port]),
        .wr_addr({wp_buffer_q[port], wp_index_q[port]}),
        .wr_data(fr_tn_cw[port].word)
    );
  end

  // READER
  hfh_cw_tunnel_ul_reader #(
      .WORD_IDX_W(WORD_IDX_W),
      .RAM_ADDR_W(RAM_ADDR_W)
  ) u_reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (regs_ul_clear),
      .start           (reader_start),
      .start_port      (dm_tn_rd_port),
      .start_buffer    (read_buffer[dm_tn_rd_port]),
      .start_words     (words_q[dm_tn_rd_port]),
      .start_word_bytes(word_bytes_q[dm_tn_rd_port]),
      .busy            (reader_busy),
      .ram_rd_req      (ram_rd_req),
      .ram_rd_addr     (ram_rd_addr),
      .ram_rd_port     (ram_rd_port),
      .ram_rd_data     (ram_rd_data[ram_rd_port]),
      .tn_dm_data_valid(tn_dm_data_valid),
      .dm_tn_data_ready(dm_tn_data_ready),
      .tn_dm_data      (tn_dm_data),
      .finish          (reader_finish),
      .finish_port     (reader_finish_port),
      .finish_buffer   (reader_finish_buffer)
  );

  // DROP EVENTS
  // Each drop raises the global and the port's counter together, one drop per cycle. Drops
  // counted before an uplink reset are still sent during it. From the stop on nothing is counted,
  // because the framers then report their BFs as not good.
  logic [NUM_PORTS-1:0][PENDING_W-1:0] pending_q;
  logic [NUM_PORTS-1:0]                pending_any;
  logic                                send;
  logic [   PORT_W-1:0]                send_port;

  always_comb begin
    send = 1'b0;
    send_port = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      pending_any[port] = (pending_q[port] != '0);
      if (pending_any[port] && !send) begin
        send = 1'b1;
        send_port = PORT_W'(port);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= '0;
      tn_regs_ul_evt <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        pending_q[port] <= pending_q[port]
                           + PENDING_W'(wp_begin[port] && stage_drops_older[port] && !regs_ul_stop)
                           + PENDING_W'(sp_drop[port] && !regs_ul_stop)
                           - PENDING_W'(send && (send_port == PORT_W'(port)));
      end
      tn_regs_ul_evt[0].valid <= send;
      tn_regs_ul_evt[0].id    <= GCNT_CW_DROPPED;
      tn_regs_ul_evt[1].valid <= send;
      tn_regs_ul_evt[1].id    <= gcnt_cw(send_port, CW_CNT_DROPPED);
    end
  end

endmodule
