// Reads one staged control-word message and packs its words into 32-byte beats.
module hfh_cw_tunnel_ul_reader
  import hfh_pkg::*;
#(
    parameter int unsigned WORD_IDX_W = 6,
    parameter int unsigned RAM_ADDR_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // REQUEST
    input  logic                     start,
    input  logic [       PORT_W-1:0] start_port,
    input  logic                     start_buffer,
    input  logic [   WORD_IDX_W-1:0] start_words,
    input  logic [CW_BYTE_CNT_W-1:0] start_word_bytes,
    output logic                     busy,

    // STAGING RAM
    output logic                  ram_rd_req,
    output logic [RAM_ADDR_W-1:0] ram_rd_addr,
    output logic [    PORT_W-1:0] ram_rd_port,
    input  logic [ CW_WORD_W-1:0] ram_rd_data,

    // DEMAPPER
    output logic          tn_dm_data_valid,
    input  logic          dm_tn_data_ready,
    output hfh_msg_beat_t tn_dm_data,

    // COMPLETION
    output logic              finish,
    output logic [PORT_W-1:0] finish_port,
    output logic              finish_buffer
);

  localparam int unsigned ACC_BYTES = ROW_BYTES - 1;  // a full row leaves at once
  localparam int unsigned WINDOW_BYTES = ROW_BYTES + CW_WORD_BYTES - 1;
  localparam int unsigned FILL_W = 5;
  localparam int unsigned SUM_W = 6;
  localparam int unsigned ROTATE_LEVELS = $clog2(CW_WORD_BYTES);

  // READ STATE
  logic                              busy_q;
  logic          [       PORT_W-1:0] port_q;
  logic                              buffer_q;
  logic          [   WORD_IDX_W-1:0] words_q;
  logic          [   WORD_IDX_W-1:0] index_q;
  logic          [CW_BYTE_CNT_W-1:0] word_bytes_q;
  logic          [       FILL_W-1:0] fill_q;  // bytes issued, modulo one beat
  logic                              flush_q;  // a last short beat follows the words
  logic                              issued_q;

  // DATA STAGE
  logic                              op_valid_q;
  logic                              op_word_q;
  logic                              op_last_q;
  logic                              op_completes_q;
  logic          [       FILL_W-1:0] op_fill_q;

  // OUTPUT
  logic          [  8*ACC_BYTES-1:0] acc_q;
  logic                              out_valid_q;
  hfh_msg_beat_t                     out_q;

  // ISSUE
  logic                              word_left;
  logic                              flush_op;
  logic                              last_word;
  logic          [        SUM_W-1:0] issue_sum;
  logic                              completes;
  logic                              slot_free;
  logic                              issue;
  logic                              issue_last;
  logic                              handshake;
  logic                              done;

  assign word_left = busy_q && !issued_q && (index_q != words_q);
  assign flush_op = busy_q && !issued_q && (index_q == words_q) && flush_q;
  assign last_word = (index_q == words_q - WORD_IDX_W'('d1));
  assign issue_sum = SUM_W'(fill_q) + SUM_W'(word_bytes_q);
  assign completes = flush_op || issue_sum[SUM_W-1] || last_word;

  // A beat-completing read only goes out when the output register is sure to be free for it
  assign handshake = out_valid_q && dm_tn_data_ready;
  assign slot_free = !(op_valid_q && op_completes_q) && (!out_valid_q || handshake);
  assign issue = (word_left || flush_op) && (!completes || slot_free);
  assign issue_last = flush_op || (last_word && (issue_sum <= SUM_W'(ROW_BYTES)));

  assign ram_rd_req = issue && word_left;
  assign ram_rd_addr = {buffer_q, index_q};
  assign ram_rd_port = port_q;

  assign done = handshake && out_q.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      port_q       <= '0;
      buffer_q     <= 1'b0;
      words_q      <= '0;
      index_q      <= '0;
      word_bytes_q <= '0;
      fill_q       <= '0;
      flush_q      <= 1'b0;
      issued_q     <= 1'b0;
    end else if (clear) begin
      busy_q   <= 1'b0;
      flush_q  <= 1'b0;
      issued_q <= 1'b0;
    end else if (start) begin
      busy_q       <= 1'b1;
      port_q       <= start_port;
      buffer_q     <= start_buffer;
      words_q      <= start_words;
      index_q      <= '0;
      word_bytes_q <= start_word_bytes;
      fill_q       <= '0;
      flush_q      <= 1'b0;
      issued_q     <= 1'b0;
    end else begin
      if (issue && word_left) begin
        index_q <= index_q + WORD_IDX_W'('d1);
        fill_q  <= issue_sum[FILL_W-1:0];
        if (last_word) begin
          flush_q  <= !issue_last;
          issued_q <= issue_last;
        end
      end else if (issue) begin
        flush_q  <= 1'b0;
        issued_q <= 1'b1;
      end
      if (done) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q     <= 1'b0;
      op_word_q      <= 1'b0;
      op_last_q      <= 1'b0;
      op_completes_q <= 1'b0;
      op_fill_q      <= '0;
    end else if (clear) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue;
      if (issue) begin
        op_word_q      <= word_left;
        op_last_q      <= issue_last;
        op_completes_q <= completes;
        op_fill_q      <= fill_q;
      end
    end
  end

  // PLACEMENT
  // The word is rotated by the fill so that window byte b takes rotated byte b mod 16, and the
  // mask keeps its first t bytes only. Bytes of the accumulator from the fill on are always zero.
  logic [     CW_WORD_W-1:0] rotate_stage[ROTATE_LEVELS+1];
  logic [     CW_WORD_W-1:0] rotated;
  logic [   CW_WORD_BYTES:0] word_mask;
  logic [  WINDOW_BYTES-1:0] place_mask;
  logic [8*WINDOW_BYTES-1:0] window;
  logic [         SUM_W-1:0] data_sum;

  assign rotate_stage[0] = ram_rd_data;

  for (genvar level = 0; level < ROTATE_LEVELS; level++) begin : g_rotate
    localparam int unsigned STEP = 8 << level;

    assign rotate_stage[level+1] = op_fill_q[level]
        ? {rotate_stage[level][CW_WORD_W-STEP-1:0], rotate_stage[level][CW_WORD_W-1-:STEP]}
        : rotate_stage[level];
  end

  assign rotated = rotate_stage[ROTATE_LEVELS];
  assign word_mask = ~({(CW_WORD_BYTES + 1) {1'b1}} << word_bytes_q);
  assign place_mask = WINDOW_BYTES'(word_mask) << op_fill_q;
  assign data_sum = SUM_W'(op_fill_q) + SUM_W'(word_bytes_q);

  always_comb begin
    for (int unsigned b = 0; b < WINDOW_BYTES; b++) begin
      if (place_mask[b]) begin
        window[8*b+:8] = rotated[8*(b%CW_WORD_BYTES)+:8];
      end else if (b < ACC_BYTES) begin
        window[8*b+:8] = acc_q[8*b+:8];
      end else begin
        window[8*b+:8] = 8'h00;
      end
    end
  end

  // PACKING
  logic                            beat_now;
  hfh_msg_beat_t                   beat_next;
  logic                            acc_load;
  logic          [8*ACC_BYTES-1:0] acc_next;

  always_comb begin
    beat_now  = 1'b0;
    beat_next = out_q;
    acc_load  = 1'b0;
    acc_next  = acc_q;
    if (op_valid_q && !op_word_q) begin
      beat_now         = 1'b1;
      beat_next.data   = ROW_W'(acc_q);
      beat_next.nbytes = 6'(op_fill_q);
      beat_next.last   = 1'b1;
      acc_load         = 1'b1;
      acc_next         = '0;
    end else if (op_valid_q && data_sum[SUM_W-1]) begin
      beat_now         = 1'b1;
      beat_next.data   = window[ROW_W-1:0];
      beat_next.nbytes = 6'(ROW_BYTES);
      beat_next.last   = op_last_q;
      acc_load         = 1'b1;
      acc_next         = (8 * ACC_BYTES)'(window[8*WINDOW_BYTES-1:ROW_W]);
    end else if (op_valid_q && op_last_q) begin
      beat_now         = 1'b1;
      beat_next.data   = window[ROW_W-1:0];
      beat_next.nbytes = data_sum;
      beat_next.last   = 1'b1;
      acc_load         = 1'b1;
      acc_next         = '0;
    end else if (op_valid_q) begin
      acc_load = 1'b1;
      acc_next = window[8*ACC_BYTES-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q       <= '0;
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (clear) begin
      acc_q       <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (beat_now) begin
        out_valid_q <= 1'b1;
        out_q       <= beat_next;
      end else if (handshake) begin
        out_valid_q <= 1'b0;
      end
      if (acc_load) begin
        acc_q <= acc_next;
      end
    end
  end

  assign busy = busy_q;
  assign tn_dm_data_valid = out_valid_q;
  assign tn_dm_data = out_q;
  assign finish = done;
  assign finish_port = port_q;
  assign finish_buffer = buffer_q;

endmodule
