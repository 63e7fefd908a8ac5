// Uplink demapper appender, joins piece pairs into each message's byte stream.
module hfh_ul_demapper_appender
  import hfh_pkg::*;
#(
    localparam int unsigned PIECE_LEN_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // PIECES
    input  logic                   lane0_app_piece_valid,
    output logic                   app_lane0_piece_ready,
    input  logic [      ROW_W-1:0] lane0_app_piece_data,
    input  logic [PIECE_LEN_W-1:0] lane0_app_piece_len,
    input  logic                   lane0_app_piece_pair,
    input  logic                   lane0_app_piece_last,
    input  logic                   lane1_app_piece_valid,
    output logic                   app_lane1_piece_ready,
    input  logic [      ROW_W-1:0] lane1_app_piece_data,
    input  logic [PIECE_LEN_W-1:0] lane1_app_piece_len,
    input  logic                   lane1_app_piece_pair,
    input  logic                   lane1_app_piece_last,

    // MESSAGE DATA
    output logic          app_pk_data_valid,
    input  logic          pk_app_data_ready,
    output hfh_msg_beat_t app_pk_data
);

  localparam int unsigned PAIR_W = 2 * ROW_W;
  localparam int unsigned ACC_W = 3 * ROW_W;
  localparam int unsigned PAIR_LEN_W = PIECE_LEN_W + 1;
  localparam int unsigned FILL_W = PAIR_LEN_W;
  localparam int unsigned OUT_DEPTH = 2;

  // PAIR MERGE
  // A lone piece, or a pair whose second piece is flagged, moves the first piece of the next
  // pair to the other lane, as in the cutter.
  logic                   first_lane;
  logic                   first_valid;
  logic [      ROW_W-1:0] first_data;
  logic [PIECE_LEN_W-1:0] first_len;
  logic                   first_pair;
  logic                   first_last;
  logic                   second_valid;
  logic [      ROW_W-1:0] second_data;
  logic [PIECE_LEN_W-1:0] second_len;
  logic                   second_turn;
  logic                   pair_take;
  logic                   pair_valid;
  logic [     PAIR_W-1:0] pair_data;
  logic [ PAIR_LEN_W-1:0] pair_len;
  logic                   pair_last;
  logic                   pair_accept;
  logic [     PAIR_W-1:0] merged_data;
  logic [ PAIR_LEN_W-1:0] merged_len;

  assign first_valid = first_lane ? lane1_app_piece_valid : lane0_app_piece_valid;
  assign first_data = first_lane ? lane1_app_piece_data : lane0_app_piece_data;
  assign first_len = first_lane ? lane1_app_piece_len : lane0_app_piece_len;
  assign first_pair = first_lane ? lane1_app_piece_pair : lane0_app_piece_pair;
  assign first_last = first_lane ? lane1_app_piece_last : lane0_app_piece_last;
  assign second_valid = first_lane ? lane0_app_piece_valid : lane1_app_piece_valid;
  assign second_data = first_lane ? lane0_app_piece_data : lane1_app_piece_data;
  assign second_len = first_lane ? lane0_app_piece_len : lane1_app_piece_len;
  assign second_turn = first_lane ? lane0_app_piece_pair : lane1_app_piece_pair;

  assign pair_take = !clear && first_valid && (!first_pair || second_valid)
                     && (!pair_valid || pair_accept);
  assign app_lane0_piece_ready = pair_take && (!first_lane || first_pair);
  assign app_lane1_piece_ready = pair_take && (first_lane || first_pair);

  always_comb begin
    merged_data = PAIR_W'(first_data);
    merged_len  = PAIR_LEN_W'(first_len);
    if (first_pair) begin
      merged_data = merged_data | (PAIR_W'(second_data) << first_len);
      merged_len  = merged_len + PAIR_LEN_W'(second_len);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
      first_lane <= 1'b0;
    end else if (clear) begin
      pair_valid <= 1'b0;
      first_lane <= 1'b0;
    end else begin
      if (pair_take) begin
        pair_valid <= 1'b1;
      end else if (pair_accept) begin
        pair_valid <= 1'b0;
      end
      if (pair_take && (!first_pair || second_turn)) begin
        first_lane <= !first_lane;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pair_take) begin
      pair_data <= merged_data;
      pair_len  <= merged_len;
      pair_last <= first_last;
    end
  end

  // ACCUMULATOR
  // Bits above fill are kept at zero, which gives the padding of the last byte.
  logic          [ ACC_W-1:0] acc;
  logic          [FILL_W-1:0] fill;
  logic                       ending;  // acc holds the end of a message
  logic          [       1:0] out_count;
  logic                       emit;
  logic                       emit_full;
  logic          [FILL_W-1:0] remaining;
  logic          [ ACC_W-1:0] acc_kept;
  hfh_msg_beat_t              beat;

  assign emit_full = fill >= FILL_W'(ROW_W);
  assign emit = !clear && (out_count < 2'(OUT_DEPTH)) && (emit_full || (ending && (fill != '0)));
  assign remaining = !emit ? fill : (emit_full ? fill - FILL_W'(ROW_W) : '0);
  assign acc_kept = !emit ? acc : (emit_full ? (acc >> ROW_W) : '0);
  assign pair_accept = !clear && pair_valid
                       && ((remaining == '0) || (!ending && (remaining <= FILL_W'(ROW_W))));

  assign beat.data = acc[ROW_W-1:0];
  assign beat.nbytes = emit_full ? 6'd32 : 6'((fill + FILL_W'(3'd7)) >> 3);
  assign beat.last = ending && (fill <= FILL_W'(ROW_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc    <= '0;
      fill   <= '0;
      ending <= 1'b0;
    end else if (clear) begin
      acc    <= '0;
      fill   <= '0;
      ending <= 1'b0;
    end else if (emit || pair_accept) begin
      if (pair_accept) begin
        acc    <= acc_kept | (ACC_W'(pair_data) << remaining);
        fill   <= remaining + pair_len;
        ending <= pair_last;
      end else begin
        acc    <= acc_kept;
        fill   <= remaining;
        ending <= ending && (remaining != '0);
      end
    end
  end

  // OUTPUT FIFO
  hfh_msg_beat_t out_mem    [OUT_DEPTH];
  logic          out_wr_ptr;
  logic          out_rd_ptr;
  logic          out_pop;

  assign app_pk_data_valid = (out_count != '0);
  assign app_pk_data = out_mem[out_rd_ptr];
  assign out_pop = app_pk_data_valid && pk_app_data_ready;

  always_ff @(posedge clk) begin
    if (emit) begin
      out_mem[out_wr_ptr] <= beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr <= 1'b0;
      out_rd_ptr <= 1'b0;
      out_count  <= '0;
    end else if (clear) begin
      out_wr_ptr <= 1'b0;
      out_rd_ptr <= 1'b0;
      out_count  <= '0;
    end else begin
      if (emit) begin
        out_wr_ptr <= !out_wr_ptr;
      end
      if (out_pop) begin
        out_rd_ptr <= !out_rd_ptr;
      end
      out_count <= out_count + 2'(emit) - 2'(out_pop);
    end
  end

endmodule
