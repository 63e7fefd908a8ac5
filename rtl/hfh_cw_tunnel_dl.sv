// Downlink half of the control-word tunnel: checks, stores and plays received control words.
module hfh_cw_tunnel_dl
  import hfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input hfh_cw_cfg_t   [NUM_PORTS-1:0] regs_cw_cfg,
    input hfh_port_cfg_t [NUM_PORTS-1:0] regs_port_cfg,
    input logic                          regs_dl_clear,

    // TIME
    input hfh_port_time_t [NUM_PORTS-1:0] tim_tx_port_time,
    input logic           [NUM_PORTS-1:0] tim_tx_renumber,

    // RECEIVED MESSAGES
    input  logic            rp_tn_cw_valid,
    output logic            tn_rp_cw_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // rows are written whole, so nbytes is not needed
    input  hfh_cw_rx_beat_t rp_tn_cw,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            rp_tn_frame_valid,
    input  logic            rp_tn_frame_good,

    // WORDS AND EVENTS
    output hfh_cw_tx_t      [NUM_PORTS-1:0] tn_tm_cw,
    output hfh_global_evt_t                 tn_regs_dl_evt
);

  localparam int unsigned HF_W = 16;  // hyperframe over 256 radio frames
  localparam int unsigned HF_COUNT = 256 * Z_COUNT;
  localparam int unsigned QUARTER_W = HF_W + 2;
  localparam int unsigned QUARTER_COUNT = 4 * HF_COUNT;
  localparam int unsigned DIST_W = QUARTER_W + 1;
  localparam int unsigned NS_W = 6;
  localparam int unsigned XS_W = 2;
  localparam int unsigned SLOT_ROWS = 32;  // 63 words of 16 bytes fit in 32 rows
  localparam int unsigned ROW_IDX_W = 5;
  localparam int unsigned ROW_CNT_W = 6;
  localparam int unsigned STORE_ADDR_W = PORT_W + XS_W + ROW_IDX_W;
  localparam int unsigned BYTE_IDX_W = 5;  // byte in a row
  localparam int unsigned OFFSET_W = ROW_IDX_W + BYTE_IDX_W;
  localparam int unsigned LIST_IDX_W = 6;
  localparam int unsigned LIST_CNT_W = 7;
  localparam int unsigned SIZE_W = 16;
  localparam int unsigned LOST_CNT_W = 3;  // LOST events waiting per port, up to 6
  localparam logic [1:0] RESTART_RUN = 2'd3;  // the fourth window failure restarts
  localparam logic signed [DIST_W-1:0] HALF_SPAN = DIST_W'(QUARTER_COUNT / 2);
  localparam logic signed [DIST_W-1:0] FULL_SPAN = DIST_W'(QUARTER_COUNT);
  localparam logic signed [DIST_W-1:0] EARLY_QUARTERS = DIST_W'(CW_XS_COUNT);

  typedef enum logic [2:0] {
    ST_OK,
    ST_UNKNOWN,
    ST_FORMAT,
    ST_LATE,
    ST_EARLY,
    ST_DUPLICATE
  } status_e;

  typedef struct packed {
    status_e              status;
    logic                 window_fail;
    logic [PORT_W-1:0]    port;
    logic [QUARTER_W-1:0] quarter;      // Xs in bits 1:0
    logic [SEQ_W-1:0]     seq;
  } entry_t;

  typedef enum logic [2:0] {
    RX_IDLE,
    RX_HEADER,
    RX_DECIDE,
    RX_DATA,
    RX_SKIP,
    RX_COMMIT
  } rx_state_e;

  function automatic logic [HF_W-1:0] hyperframe(input logic [RFN_LOW_W-1:0] rfn,
                                                 input logic [Z_W-1:0] z);
    hyperframe = HF_W'(rfn) * HF_W'(Z_COUNT) + HF_W'(z);
  endfunction

  // Signed distance in quarters, modulo 256 radio frames
  function automatic logic signed [DIST_W-1:0] quarter_distance(input logic [QUARTER_W-1:0] to,
                                                                input logic [QUARTER_W-1:0] from);
    logic signed [DIST_W-1:0] diff;
    diff = signed'({1'b0, to}) - signed'({1'b0, from});
    if (diff >= HALF_SPAN) begin
      diff = diff - FULL_SPAN;
    end else if (diff < -HALF_SPAN) begin
      diff = diff + FULL_SPAN;
    end
    quarter_distance = diff;
  endfunction

  // Row bytes from shift on, wrapping at the row end
  function automatic logic [CW_WORD_W-1:0] row_rotate(input logic [ROW_W-1:0] row,
                                                      input logic [BYTE_IDX_W-1:0] shift);
    logic [ROW_W-1:0] stage;
    stage = row;
    for (int level = BYTE_IDX_W - 1; level >= 0; level--) begin
      if (shift[level]) begin
        stage = (stage >> (8 << level)) | (stage << (ROW_W - (8 << level)));
      end
    end
    row_rotate = stage[CW_WORD_W-1:0];
  endfunction

  // Word bytes that come from the row read, the first or the second of a word
  // that crosses a row end
  function automatic logic [CW_WORD_W-1:0] word_mask(input logic [CW_BYTE_CNT_W-1:0] count,
                                                     input logic [BYTE_IDX_W-1:0] shift,
                                                     input logic second);
    for (int unsigned i = 0; i < CW_WORD_BYTES; i++) begin
      logic wrapped;
      wrapped = ((BYTE_IDX_W + 1)'(i) + (BYTE_IDX_W + 1)'(shift)) >= (BYTE_IDX_W + 1)'(ROW_BYTES);
      word_mask[8*i+:8] = ((CW_BYTE_CNT_W'(i) < count) && (wrapped == second)) ? 8'hFF : 8'h00;
    end
  endfunction

  // PORT STATE
  logic            [    NUM_PORTS-1:0]                  port_active;
  logic            [    NUM_PORTS-1:0]                  port_reset;  // inactive or renumbered
  logic            [    NUM_PORTS-1:0]                  begin_bf;  // begins preparing the next BF
  logic                                                 begin_any;
  logic            [    NUM_PORTS-1:0]                  known_q;  // C is known
  logic            [    NUM_PORTS-1:0][  QUARTER_W-1:0] position_q;  // quarter holding C
  logic            [    NUM_PORTS-1:0]                  boundary_q;  // C is a quarter's first BF
  logic            [    NUM_PORTS-1:0]                  playing_q;  // quarter in play was committed
  logic            [    NUM_PORTS-1:0][CW_XS_COUNT-1:0] committed_q;
  logic            [    NUM_PORTS-1:0][CW_XS_COUNT-1:0] claimed_q;  // passed in this frame
  logic            [    NUM_PORTS-1:0][ LOST_CNT_W-1:0] lost_count_q;  // LOST events waiting
  logic            [    NUM_PORTS-1:0]                  lost_pending;
  logic            [    NUM_PORTS-1:0]                  renumber_loss;
  logic                                                 renumber_any;
  logic            [    NUM_PORTS-1:0]                  read_pending_q;
  hfh_cw_tx_t      [    NUM_PORTS-1:0]                  word_q;

  // Sequence window
  logic            [    NUM_PORTS-1:0]                  seq_known_q;
  logic            [    NUM_PORTS-1:0][      SEQ_W-1:0] seq_last_q;
  logic            [    NUM_PORTS-1:0][            1:0] run_q;

  // Commit results
  logic                                                 commit_fire;
  logic                                                 commit_set;
  logic                                                 commit_seq;
  logic                                                 commit_run_write;
  logic            [              1:0]                  commit_run;
  hfh_global_evt_t                                      commit_evt;
  entry_t                                               commit_entry;

  // Word store access
  logic                                                 read_issue;
  logic                                                 read_first;
  logic            [       PORT_W-1:0]                  read_port;
  logic            [ STORE_ADDR_W-1:0]                  read_addr;
  logic                                                 read_second_q;
  logic            [ STORE_ADDR_W-1:0]                  read_second_addr_q;
  logic            [       PORT_W-1:0]                  read_second_port_q;
  logic                                                 return_q;
  logic                                                 return_second_q;
  logic            [       PORT_W-1:0]                  return_port_q;
  logic            [   BYTE_IDX_W-1:0]                  return_shift_q;
  logic            [CW_BYTE_CNT_W-1:0]                  return_bytes_q;
  logic            [     OFFSET_W-1:0]                  read_offset;
  logic            [   BYTE_IDX_W-1:0]                  read_shift;
  logic            [CW_BYTE_CNT_W-1:0]                  read_bytes;
  logic                                                 read_crosses;
  logic            [    CW_WORD_W-1:0]                  return_word;
  logic            [    CW_WORD_W-1:0]                  return_mask;
  logic                                                 write_emit;
  logic            [ STORE_ADDR_W-1:0]                  write_addr;
  logic            [        ROW_W-1:0]                  read_row;

  // Byte offset of the next word to play in the slot
  logic            [    NUM_PORTS-1:0][   OFFSET_W-1:0] play_offset_q;

  // Receive state
  rx_state_e                                            state_q;
  logic            [       PORT_W-1:0]                  check_port_q;
  logic                                                 check_unknown_q;
  logic                                                 check_format_q;
  logic                                                 check_window_q;
  logic            [    QUARTER_W-1:0]                  check_quarter_q;
  logic                                                 decide;
  status_e                                              decide_status;
  logic            [    ROW_CNT_W-1:0]                  row_q;  // next row of the message
  logic            [   LIST_CNT_W-1:0]                  list_count_q;
  logic                                                 frame_pending_q;
  logic                                                 frame_good_q;
  logic            [   LIST_IDX_W-1:0]                  commit_index_q;
  logic                                                 fetched_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_flags
    assign port_active[port] = regs_cw_cfg[port].active;
    assign port_reset[port]  = !port_active[port] || tim_tx_renumber[port];
    assign begin_bf[port]    = tim_tx_port_time[port].bf_start && !port_reset[port];
  end

  assign begin_any = |begin_bf;
  assign renumber_any = |(tim_tx_renumber & port_active);

  // Lowest port with a LOST event waiting
  logic [NUM_PORTS-1:0]           lost_first;
  logic [NUM_PORTS-1:0]           quarter_start_all;
  logic [NUM_PORTS-1:0][XS_W-1:0] next_xs_all;
  logic [   PORT_W-1:0]           lost_port;

  assign lost_first = lost_pending & (~lost_pending + 1'b1);

  always_comb begin
    lost_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (lost_pending[port]) begin
        lost_port = PORT_W'(unsigned'(port));
      end
    end
  end

  // PLAY SIDE
  // The word of BF T+1 is read at the start of BF T, when C moves to T+2, so no
  // message that the new C admits can overwrite it first. A slot is emptied when
  // its quarter begins, which nothing outside can tell from emptying it after the
  // quarter, because a message for that slot is late or early until then.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_play
    logic [ RFN_LOW_W-1:0] now_rfn;
    logic [       Z_W-1:0] now_z;
    logic [       X_W-1:0] now_x;
    logic [       X_W-1:0] next_x;
    logic [       Z_W-1:0] next_z;
    logic [      NS_W-1:0] next_ns;
    logic [      XS_W-1:0] next_xs;
    logic                  next_tunneled;
    logic                  quarter_start;
    logic                  slot_selected;
    logic [       X_W-1:0] after_x;
    logic [      HF_W-1:0] now_hf;
    logic [      HF_W-1:0] after_hf;
    logic                  lost_emit;
    logic                  quarter_lost;
    logic [LOST_CNT_W-1:0] discarded;

    assign now_rfn = tim_tx_port_time[port].rfn[RFN_LOW_W-1:0];
    assign now_z = tim_tx_port_time[port].z;
    assign now_x = tim_tx_port_time[port].x;
    assign next_x = now_x + X_W'(1'b1);
    assign next_z = (now_x != '1) ? now_z : (now_z == Z_W'(Z_COUNT - 1)) ? '0 : now_z + Z_W'(1'b1);
    assign next_ns = next_x[NS_W-1:0];
    assign next_xs = next_x[X_W-1:NS_W];
    assign slot_selected = regs_cw_cfg[port].xs_select[next_xs];
    assign next_tunneled = (next_ns != '0) && regs_cw_cfg[port].ns_select[next_ns] && slot_selected;
    assign quarter_start = (next_ns == '0);
    assign after_x = now_x + X_W'(2'd2);
    assign now_hf = hyperframe(now_rfn, now_z);
    assign after_hf = (now_x < X_W'(8'd254)) ? now_hf
                    : (now_hf == HF_W'(HF_COUNT - 1)) ? '0 : now_hf + HF_W'(1'b1);
    assign lost_emit = lost_first[port];
    assign lost_pending[port] = lost_count_q[port] != '0;
    assign quarter_lost = begin_bf[port] && quarter_start && slot_selected
                        && !committed_q[port][next_xs] && !regs_dl_clear;

    // A renumbering discards the committed slots of quarters not yet begun, each counting
    // LOST once. A commit of the same cycle is held back by renumber_any, so none is missed.
    assign renumber_loss[port] = tim_tx_renumber[port] && port_active[port] && !regs_dl_clear;
    assign discarded = LOST_CNT_W'(unsigned'($countones(committed_q[port])));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lost_count_q[port] <= '0;
      end else if (!port_active[port] || regs_dl_clear) begin
        lost_count_q[port] <= '0;
      end else begin
        lost_count_q[port] <= lost_count_q[port] - LOST_CNT_W'(lost_emit)
                            + LOST_CNT_W'(quarter_lost)
                            + (renumber_loss[port] ? discarded : '0);
      end
    end
    assign quarter_start_all[port] = quarter_start;
    assign next_xs_all[port] = next_xs;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        known_q[port]        <= 1'b0;
        position_q[port]     <= '0;
        boundary_q[port]     <= 1'b0;
        playing_q[port]      <= 1'b0;
        read_pending_q[port] <= 1'b0;
        play_offset_q[port]  <= '0;
        word_q[port]         <= '0;
      end else if (port_reset[port]) begin
        known_q[port]        <= 1'b0;
        playing_q[port]      <= 1'b0;
        read_pending_q[port] <= 1'b0;
        word_q[port]         <= '0;
      end else begin
        if (read_first && (read_port == PORT_W'(unsigned'(port)))) begin
          read_pending_q[port] <= 1'b0;
          play_offset_q[port]  <= play_offset_q[port] + OFFSET_W'(read_bytes);
        end
        if (return_q && (return_port_q == PORT_W'(unsigned'(port))) && !regs_dl_clear) begin
          word_q[port].word <= (word_q[port].word & ~return_mask) | (return_word & return_mask);
        end
        if (regs_dl_clear) begin
          playing_q[port]      <= 1'b0;
          read_pending_q[port] <= 1'b0;
          word_q[port].word    <= '0;
        end

        if (begin_bf[port]) begin
          known_q[port]    <= 1'b1;
          position_q[port] <= {after_hf, after_x[X_W-1:NS_W]};
          boundary_q[port] <= (after_x[NS_W-1:0] == '0);
          word_q[port]     <= '{valid: next_tunneled, z: next_z, x: next_x, word: '0};
          if (quarter_start) begin
            playing_q[port]     <= slot_selected && committed_q[port][next_xs] && !regs_dl_clear;
            play_offset_q[port] <= '0;
          end else begin
            read_pending_q[port] <= next_tunneled && playing_q[port] && !regs_dl_clear;
          end
        end
      end
    end

    assign tn_tm_cw[port].valid = word_q[port].valid && port_active[port] && !tim_tx_renumber[port];
    assign tn_tm_cw[port].z = word_q[port].z;
    assign tn_tm_cw[port].x = word_q[port].x;
    // The word register still holds the word prepared before a downlink reset in the reset's
    // first cycle, so the output is cleared here as well.
    assign tn_tm_cw[port].word = regs_dl_clear ? '0 : word_q[port].word;
  end

  // WORD STORE
  // A slot holds the message data as received, 32 bytes a row, so every beat is one
  // row write. The play side counts the word's byte offset as X advances through the
  // quarter. A word that crosses a row end takes a second read in the next cycle.
  // Reads go first, and beats wait while one is pending, so that a message accepted
  // for the next lap of a slot never overwrites a word still to be played.
  always_comb begin
    read_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (read_pending_q[port]) begin
        read_port = PORT_W'(unsigned'(port));
      end
    end
  end

  assign read_first = !read_second_q && (|read_pending_q);
  assign read_issue = read_second_q || (|read_pending_q);
  assign read_offset = play_offset_q[read_port];
  assign read_shift = read_offset[BYTE_IDX_W-1:0];
  assign read_bytes = option_tcw_bytes(regs_port_cfg[read_port].option);
  assign read_crosses = ((BYTE_IDX_W + 1)'(read_shift) + (BYTE_IDX_W + 1)'(read_bytes))
                      > (BYTE_IDX_W + 1)'(ROW_BYTES);
  assign read_addr = read_second_q ? read_second_addr_q
                   : {read_port, word_q[read_port].x[X_W-1:NS_W], read_offset[OFFSET_W-1:BYTE_IDX_W]};

  hfh_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(NUM_PORTS * CW_XS_COUNT * SLOT_ROWS)
  ) u_rows (
      .clk  (clk),
      .req  (read_issue || write_emit),
      .write(!read_issue),
      .addr (read_issue ? read_addr : write_addr),
      .wdata(rp_tn_cw.data),
      .rdata(read_row)
  );

  // A read whose port begins a BF or is reset meanwhile is dropped, and so is its second row
  logic first_kept;
  logic second_kept;

  assign first_kept = read_first && !begin_bf[read_port] && !port_reset[read_port] && !regs_dl_clear;
  assign second_kept = !begin_bf[read_second_port_q] && !port_reset[read_second_port_q]
                    && !regs_dl_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_second_q      <= 1'b0;
      read_second_addr_q <= '0;
      read_second_port_q <= '0;
      return_q           <= 1'b0;
      return_second_q    <= 1'b0;
      return_port_q      <= '0;
      return_shift_q     <= '0;
      return_bytes_q     <= '0;
    end else begin
      if (read_second_q) begin
        read_second_q   <= 1'b0;
        return_q        <= second_kept;
        return_second_q <= 1'b1;
        return_port_q   <= read_second_port_q;
      end else begin
        read_second_q      <= first_kept && read_crosses;
        read_second_addr_q <= read_addr + STORE_ADDR_W'(1'b1);
        read_second_port_q <= read_port;
        return_q           <= first_kept;
        return_second_q    <= 1'b0;
        return_port_q      <= read_port;
      end
      if (read_first) begin
        return_shift_q <= read_shift;
        return_bytes_q <= read_bytes;
      end
    end
  end

  assign return_word = row_rotate(read_row, return_shift_q);
  assign return_mask = word_mask(return_bytes_q, return_shift_q, return_second_q);

  // HEADER CHECKS
  // The first beat stays on the input while its header is judged. The window is
  // judged here too, because no commit runs while a frame is received.
  hfh_cw_hdr_t                     header;
  logic        [       PORT_W-1:0] header_port;
  logic        [CW_BYTE_CNT_W-1:0] header_bytes;
  logic        [           NS_W:0] header_count;
  logic        [       SIZE_W-1:0] header_size;
  logic                            header_format;
  logic                            header_window;
  logic        [        SEQ_W-1:0] seq_diff;
  logic signed [        SEQ_W+1:0] seq_diff_ext;
  logic signed [        SEQ_W+1:0] window_ext;

  assign header = rp_tn_cw.hdr;
  assign header_port = header.flow[PORT_W-1:0];
  assign header_bytes = option_tcw_bytes(regs_port_cfg[header_port].option);
  assign header_count = (NS_W + 1)'(unsigned'($countones(
      regs_cw_cfg[header_port].ns_select[CW_NS_COUNT-1:1]
  )));
  assign header_size = SIZE_W'(MSG_HDR_BYTES) + SIZE_W'(header_count) * SIZE_W'(header_bytes);
  assign header_format = (header.flow[7:6] != '0) || (header.format != 8'(header_bytes))
                      || (header.n_log2 != 8'(CW_NLOG2)) || (header.payload_size != header_size)
                      || (header.x[NS_W-1:0] != '0)
                      || !regs_cw_cfg[header_port].xs_select[header.x[X_W-1:NS_W]]
                      || (header.z >= Z_W'(Z_COUNT));
  assign seq_diff = header.seq - seq_last_q[header_port];
  assign seq_diff_ext = signed'((SEQ_W + 2)'(signed'(seq_diff)));
  assign window_ext = signed'((SEQ_W + 2)'(regs_cw_cfg[header_port].seq_window));
  assign header_window = seq_known_q[header_port] && (regs_cw_cfg[header_port].seq_window != '0)
                      && !((seq_diff_ext + window_ext > 0) && (seq_diff_ext <= window_ext));

  // Late, early and duplicate, after any BF begun in the same cycle
  logic signed [DIST_W-1:0] check_distance;
  logic                     check_late;
  logic                     check_early;
  logic                     check_duplicate;

  assign check_distance = quarter_distance(check_quarter_q, position_q[check_port_q]);
  assign check_late = known_q[check_port_q] && ((check_distance < 0)
                      || ((check_distance == '0) && !boundary_q[check_port_q]));
  assign check_early = !known_q[check_port_q] || (check_distance >= EARLY_QUARTERS);
  assign check_duplicate = committed_q[check_port_q][check_quarter_q[XS_W-1:0]]
                        || claimed_q[check_port_q][check_quarter_q[XS_W-1:0]];

  always_comb begin
    if (check_unknown_q) begin
      decide_status = ST_UNKNOWN;
    end else if (check_format_q) begin
      decide_status = ST_FORMAT;
    end else if (check_late) begin
      decide_status = ST_LATE;
    end else if (check_early) begin
      decide_status = ST_EARLY;
    end else if (check_duplicate) begin
      decide_status = ST_DUPLICATE;
    end else begin
      decide_status = ST_OK;
    end
  end

  assign decide = (state_q == RX_DECIDE) && !begin_any && !regs_dl_clear;

  // DATA ROWS
  // Beat i of a stored message is row i of its slot. The first beat is taken in the
  // cycle of the decision, and every beat waits only for a word read.
  logic data_take;
  logic storing;
  logic message_end;

  assign storing = (state_q == RX_DATA) || (decide && (decide_status == ST_OK));

  always_comb begin
    data_take = 1'b0;
    if (rp_tn_cw_valid && !regs_dl_clear) begin
      if (state_q == RX_SKIP) begin
        data_take = 1'b1;
      end else if ((state_q == RX_DATA) || (state_q == RX_DECIDE)) begin
        data_take = ((state_q == RX_DATA) || decide) && !read_issue;
      end else if ((state_q == RX_IDLE) && !rp_tn_cw.first && !frame_pending_q) begin
        data_take = 1'b1;
      end
    end
  end

  assign write_emit = data_take && storing && !rp_tn_cw.dropped && (row_q < ROW_CNT_W'(SLOT_ROWS));
  assign write_addr = {check_port_q, check_quarter_q[XS_W-1:0], row_q[ROW_IDX_W-1:0]};

  assign tn_rp_cw_ready = data_take;
  assign message_end = data_take && rp_tn_cw.last && (state_q != RX_IDLE);

  // ENTRY LIST
  entry_t list_write;
  logic   list_full;

  assign list_full = (list_count_q == LIST_CNT_W'(MAX_MSGS_PER_FRAME));
  assign list_write = '{
          status: decide_status,
          window_fail: check_window_q,
          port: check_port_q,
          quarter: check_quarter_q,
          seq: header.seq
      };

  logic                      list_read;
  logic [    LIST_IDX_W-1:0] list_read_index;
  logic [$bits(entry_t)-1:0] list_data;

  hfh_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(MAX_MSGS_PER_FRAME),
      .MACRO(1'b1)
  ) u_list (
      .clk    (clk),
      .rd_req (list_read),
      .rd_addr(list_read_index),
      .rd_data(list_data),
      .wr_req (decide && !list_full),
      .wr_addr(list_count_q[LIST_IDX_W-1:0]),
      .wr_data(list_write)
  );

  // RECEIVE SEQUENCE
  logic commit_last;
  logic frame_close;  // claims of the frame are dropped

  assign commit_last = commit_fire && (LIST_CNT_W'(commit_index_q) == list_count_q - 1'b1);
  assign frame_close = commit_last || ((state_q == RX_IDLE) && frame_pending_q
                                       && !(frame_good_q && (list_count_q != '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= RX_IDLE;
      check_port_q    <= '0;
      check_unknown_q <= 1'b0;
      check_format_q  <= 1'b0;
      check_window_q  <= 1'b0;
      check_quarter_q <= '0;
      row_q           <= '0;
      list_count_q    <= '0;
      frame_pending_q <= 1'b0;
      frame_good_q    <= 1'b0;
      commit_index_q  <= '0;
      fetched_q       <= 1'b0;
    end else if (regs_dl_clear) begin
      state_q         <= RX_IDLE;
      row_q           <= '0;
      list_count_q    <= '0;
      frame_pending_q <= 1'b0;
      frame_good_q    <= 1'b0;
      commit_index_q  <= '0;
      fetched_q       <= 1'b0;
    end else begin
      if (rp_tn_frame_valid) begin
        frame_pending_q <= 1'b1;
        frame_good_q    <= rp_tn_frame_good;
      end

      case (state_q)
        RX_IDLE: begin
          if (frame_pending_q) begin
            if (frame_good_q && (list_count_q != '0)) begin
              state_q        <= RX_COMMIT;
              commit_index_q <= '0;
              fetched_q      <= 1'b0;
            end else begin
              list_count_q    <= '0;
              frame_pending_q <= 1'b0;
            end
          end else if (rp_tn_cw_valid && rp_tn_cw.first) begin
            state_q <= RX_HEADER;
          end
        end
        RX_HEADER: begin
          check_port_q    <= header_port;
          check_unknown_q <= (header.flow[5:0] >= 6'(NUM_PORTS)) || !port_active[header_port];
          check_format_q  <= header_format;
          check_window_q  <= header_window;
          check_quarter_q <= {hyperframe(header.rfn, header.z), header.x[X_W-1:NS_W]};
          row_q           <= '0;
          state_q         <= RX_DECIDE;
        end
        RX_DECIDE: begin
          if (decide) begin
            row_q   <= ROW_CNT_W'(write_emit);
            state_q <= (decide_status == ST_OK) ? RX_DATA : RX_SKIP;
          end
          if (message_end) begin
            state_q <= RX_IDLE;
            if (!rp_tn_cw.dropped) begin
              list_count_q <= list_count_q + LIST_CNT_W'(!list_full);
            end
          end
        end
        RX_DATA, RX_SKIP: begin
          if (write_emit) begin
            row_q <= row_q + 1'b1;
          end
          if (message_end) begin
            state_q <= RX_IDLE;
            if (!rp_tn_cw.dropped) begin
              list_count_q <= list_count_q + LIST_CNT_W'(!list_full);
            end
          end
        end
        RX_COMMIT: begin
          fetched_q <= 1'b1;
          if (commit_fire) begin
            commit_index_q <= commit_index_q + 1'b1;
          end
          if (commit_last) begin
            state_q         <= RX_IDLE;
            list_count_q    <= '0;
            frame_pending_q <= 1'b0;
          end
        end
        default: begin
          state_q <= RX_IDLE;
        end
      endcase
    end
  end

  // COMMIT
  // Entries are read one per cycle in message order. The list is read again in
  // every cycle that an entry waits, because its macro holds read data for one
  // cycle only. An entry waits while a LOST event is out and in any cycle where a
  // port begins a BF or is renumbered, so that a commit racing the begin of its
  // quarter is late and one racing a renumbering is judged against the new numbering.
  logic signed [DIST_W-1:0] commit_distance;
  logic                     commit_late;
  logic        [ SEQ_W-1:0] commit_seq_diff;
  logic        [  XS_W-1:0] commit_xs;

  assign list_read = (state_q == RX_COMMIT);
  assign list_read_index = commit_fire ? commit_index_q + 1'b1 : commit_index_q;
  assign commit_entry = list_data;
  assign commit_fire = (state_q == RX_COMMIT) && fetched_q && !(|lost_pending) && !begin_any
                    && !renumber_any && !regs_dl_clear;
  assign commit_xs = commit_entry.quarter[XS_W-1:0];
  assign commit_distance = quarter_distance(commit_entry.quarter, position_q[commit_entry.port]);
  assign commit_late = !known_q[commit_entry.port] || (commit_distance < 0)
                    || ((commit_distance == '0) && !boundary_q[commit_entry.port]);
  assign commit_seq_diff = commit_entry.seq - seq_last_q[commit_entry.port];

  always_comb begin
    commit_evt       = '0;
    commit_set       = 1'b0;
    commit_seq       = 1'b0;
    commit_run_write = 1'b0;
    commit_run       = '0;
    if (commit_entry.status == ST_UNKNOWN) begin
      commit_evt = '{valid: 1'b1, id: GCNT_RX_UNKNOWN};
    end else if (!port_active[commit_entry.port]) begin
      commit_evt = '0;
    end else if (commit_entry.status == ST_FORMAT) begin
      commit_evt = '{valid: 1'b1, id: gcnt_cw(commit_entry.port, CW_CNT_FORMAT)};
    end else if (commit_entry.window_fail && !((commit_entry.status == ST_OK)
                                                && (run_q[commit_entry.port] == RESTART_RUN))) begin
      commit_evt = '{valid: 1'b1, id: gcnt_cw(commit_entry.port, CW_CNT_SEQUENCE)};
      commit_run_write = (commit_entry.status == ST_OK);
      commit_run = run_q[commit_entry.port] + 2'd1;
    end else if (commit_entry.status == ST_LATE) begin
      commit_evt = '{valid: 1'b1, id: gcnt_cw(commit_entry.port, CW_CNT_LATE)};
    end else if (commit_entry.status == ST_EARLY) begin
      commit_evt = '{valid: 1'b1, id: gcnt_cw(commit_entry.port, CW_CNT_EARLY)};
    end else if (commit_entry.status == ST_DUPLICATE) begin
      commit_evt = '{valid: 1'b1, id: gcnt_cw(commit_entry.port, CW_CNT_DUPLICATE)};
    end else begin
      commit_run_write = 1'b1;
      if (commit_late) begin
        commit_evt = '{valid: 1'b1, id: gcnt_cw(commit_entry.port, CW_CNT_LATE)};
      end else if (committed_q[commit_entry.port][commit_xs]) begin
        commit_evt = '{valid: 1'b1, id: gcnt_cw(commit_entry.port, CW_CNT_DUPLICATE)};
      end else begin
        commit_evt = '{valid: 1'b1, id: gcnt_cw(commit_entry.port, CW_CNT_ACCEPTED)};
        commit_set = 1'b1;
        commit_seq = commit_entry.window_fail || !seq_known_q[commit_entry.port]
                  || (!commit_seq_diff[SEQ_W-1] && (commit_seq_diff != '0));
      end
    end
  end

  // SLOTS AND WINDOW STATE
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slots
    logic [CW_XS_COUNT-1:0] begin_clear;

    assign begin_clear = (begin_bf[port] && quarter_start_all[port])
                       ? CW_XS_COUNT'(1'b1) << next_xs_all[port] : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        committed_q[port] <= '0;
        claimed_q[port]   <= '0;
        seq_known_q[port] <= 1'b0;
        seq_last_q[port]  <= '0;
        run_q[port]       <= '0;
      end else begin
        if (port_reset[port] || regs_dl_clear) begin
          committed_q[port] <= '0;
        end else begin
          committed_q[port] <= committed_q[port] & ~begin_clear;
          if (commit_fire && commit_set && (commit_entry.port == PORT_W'(unsigned'(port)))) begin
            committed_q[port][commit_xs] <= 1'b1;
          end
        end

        if (!port_active[port] || regs_dl_clear || frame_close) begin
          claimed_q[port] <= '0;
        end else if (decide && (decide_status == ST_OK) && (check_port_q == PORT_W'(unsigned'(port)))) begin
          claimed_q[port][check_quarter_q[XS_W-1:0]] <= 1'b1;
        end

        if (!port_active[port] || regs_dl_clear) begin
          seq_known_q[port] <= 1'b0;
          run_q[port]       <= '0;
        end else if (commit_fire && (commit_entry.port == PORT_W'(unsigned'(port)))
                     && (commit_entry.status != ST_UNKNOWN)) begin
          if (commit_run_write) begin
            run_q[port] <= commit_run;
          end
          if (commit_seq) begin
            seq_known_q[port] <= 1'b1;
            seq_last_q[port]  <= commit_entry.seq;
          end
        end
      end
    end
  end

  // EVENTS
  // LOST goes out first, the commit walk waits for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tn_regs_dl_evt <= '0;
    end else begin
      tn_regs_dl_evt <= '0;
      if (!regs_dl_clear) begin
        if (|lost_pending) begin
          tn_regs_dl_evt.valid <= 1'b1;
          tn_regs_dl_evt.id    <= gcnt_cw(lost_port, CW_CNT_LOST);
        end else if (commit_fire) begin
          tn_regs_dl_evt <= commit_evt;
        end
      end
    end
  end

endmodule
