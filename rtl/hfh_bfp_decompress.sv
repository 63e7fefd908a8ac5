// Block-floating-point decompressor, 64-bit compressed words in, one IQ sample per cycle out.
module hfh_bfp_decompress
  import hfh_pkg::*;
#(
    localparam int unsigned SAMPLE_W = 20,
    localparam int unsigned MANT_W = 16,
    localparam int unsigned EXP_W = 4,
    localparam int unsigned BLOCK_SAMPLES = 12,
    localparam int unsigned INDEX_W = 4,
    localparam int unsigned WORD_W = 64,
    localparam int unsigned COUNT_W = SAMPLES_W + NLOG_W + 1
) (
    input logic clk,
    input logic rst_n,

    // COMPRESSED WORDS, BYTE 0 IN BITS 7:0
    input  logic               pl_bfp_valid,
    output logic               bfp_pl_ready,
    input  logic [ WORD_W-1:0] pl_bfp_data,
    input  logic               pl_bfp_last,      // last word of the message
    input  logic [WIDTH_W-1:0] pl_bfp_width,     // w, 8 to 20
    input  logic [WIDTH_W-1:0] pl_bfp_mantissa,  // M, 8 to 16
    input  logic [COUNT_W-1:0] pl_bfp_samples,   // N times k, taken with the first word

    // SAMPLES, SIGN-EXTENDED FROM WIDTH BITS
    output logic                bfp_pl_sample_valid,
    input  logic                pl_bfp_sample_ready,
    output logic [SAMPLE_W-1:0] bfp_pl_i,
    output logic [SAMPLE_W-1:0] bfp_pl_q,
    output logic                bfp_pl_sample_last
);

  localparam int unsigned CHUNK_W = 2 * MANT_W;
  localparam int unsigned ACC_W = 128;
  localparam int unsigned FILL_W = 8;
  localparam int unsigned WIDE_W = MANT_W + (1 << EXP_W) - 1;

  function automatic logic [WIDE_W-1:0] expand(input logic [MANT_W-1:0] mantissa,
                                               input logic [WIDTH_W-1:0] width,
                                               input logic [EXP_W-1:0] exponent);
    logic              sign;
    logic [WIDE_W-1:0] value;
    sign = mantissa[4'(width-1'b1)];
    for (int unsigned b = 0; b < WIDE_W; b++) begin
      value[b] = (b < MANT_W && b < width) ? mantissa[b%MANT_W] : sign;
    end
    expand = value << exponent;
  endfunction

  // Rounding can carry a value one step past the largest w-bit sample, so results
  // outside the sample range are clamped.
  function automatic logic [SAMPLE_W-1:0] saturate(input logic [WIDE_W-1:0] value,
                                                   input logic [WIDTH_W-1:0] width);
    logic [WIDE_W-1:0] upper;
    logic [WIDE_W-1:0] limit;
    upper = value >> (width - 1'b1);
    limit = {WIDE_W{1'b1}} >> (width - 1'b1);
    if (upper == '0 || upper == limit) saturate = SAMPLE_W'(value);
    else if (value[WIDE_W-1]) saturate = SAMPLE_W'({WIDE_W{1'b1}} << (width - 1'b1));
    else saturate = SAMPLE_W'(~({WIDE_W{1'b1}} << (width - 1'b1)));
  endfunction

  // UNPACKER STATE
  logic [  ACC_W-1:0] acc;
  logic [ FILL_W-1:0] fill;
  logic               msg_active;
  logic               msg_last_seen;  // the message's last word is in acc
  logic [WIDTH_W-1:0] msg_mantissa;
  logic [WIDTH_W-1:0] msg_width;
  logic [COUNT_W-1:0] msg_remaining;
  logic [INDEX_W-1:0] block_index;
  logic [  EXP_W-1:0] block_exp;
  logic               active;

  logic               take_word;
  logic               consume;
  logic               consume_final;
  logic [ FILL_W-1:0] need;
  logic [ FILL_W-1:0] fill_kept;
  logic [CHUNK_W-1:0] chunk;
  logic [  EXP_W-1:0] chunk_exp;

  // EXPAND STAGE
  logic               unpack_valid;
  logic [CHUNK_W-1:0] unpack_chunk;
  logic [  EXP_W-1:0] unpack_exp;
  logic [WIDTH_W-1:0] unpack_mantissa;
  logic [WIDTH_W-1:0] unpack_width;
  logic               unpack_last;
  logic               unpack_advance;

  logic               wide_valid;
  logic [ WIDE_W-1:0] wide_i;
  logic [ WIDE_W-1:0] wide_q;
  logic [WIDTH_W-1:0] wide_width;
  logic               wide_last;
  logic               wide_advance;
  logic [ MANT_W-1:0] mant_i;
  logic [ MANT_W-1:0] mant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // WORD INTAKE
  assign take_word = active && pl_bfp_valid && (!msg_active || (!msg_last_seen && fill <= FILL_W'(WORD_W)));
  assign bfp_pl_ready = take_word;

  // SAMPLE EXTRACTION
  assign need = FILL_W'(2 * msg_mantissa) + ((block_index == 0) ? FILL_W'(8) : '0);
  assign consume = msg_active && fill >= need && unpack_advance;
  assign consume_final = consume && msg_remaining == 1;
  assign fill_kept = consume ? fill - need : fill;
  assign chunk = (block_index == 0) ? CHUNK_W'(acc >> 8) : CHUNK_W'(acc);
  assign chunk_exp = (block_index == 0) ? acc[EXP_W-1:0] : block_exp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc           <= '0;
      fill          <= '0;
      msg_active    <= 1'b0;
      msg_last_seen <= 1'b0;
      msg_mantissa  <= '0;
      msg_width     <= '0;
      msg_remaining <= '0;
      block_index   <= '0;
      block_exp     <= '0;
    end else begin
      if (consume_final) begin
        acc  <= '0;
        fill <= '0;
      end else begin
        acc  <= (consume ? acc >> need : acc) | (take_word ? ACC_W'(pl_bfp_data) << fill_kept : '0);
        fill <= fill_kept + (take_word ? FILL_W'(WORD_W) : '0);
      end

      if (take_word && !msg_active) begin
        msg_active    <= 1'b1;
        msg_mantissa  <= pl_bfp_mantissa;
        msg_width     <= pl_bfp_width;
        msg_remaining <= pl_bfp_samples;
        block_index   <= '0;
      end else if (consume_final) begin
        msg_active <= 1'b0;
      end else if (consume) begin
        msg_remaining <= msg_remaining - 1'b1;
        block_index   <= (block_index == INDEX_W'(BLOCK_SAMPLES - 1)) ? '0 : block_index + 1'b1;
      end

      if (consume_final) msg_last_seen <= 1'b0;
      else if (take_word && pl_bfp_last) msg_last_seen <= 1'b1;

      if (consume && block_index == 0) block_exp <= acc[EXP_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unpack_valid <= 1'b0;
    else if (unpack_advance) unpack_valid <= consume;
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      unpack_chunk    <= chunk;
      unpack_exp      <= chunk_exp;
      unpack_mantissa <= msg_mantissa;
      unpack_width    <= msg_width;
      unpack_last     <= consume_final;
    end
  end

  // MANTISSA EXPANSION
  assign unpack_advance = !unpack_valid || wide_advance;

  always_comb begin
    for (int unsigned b = 0; b < MANT_W; b++) begin
      mant_i[b] = unpack_chunk[2*b];
      mant_q[b] = unpack_chunk[2*b+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wide_valid <= 1'b0;
    else if (wide_advance) wide_valid <= unpack_valid;
  end

  always_ff @(posedge clk) begin
    if (wide_advance && unpack_valid) begin
      wide_i     <= expand(mant_i, unpack_mantissa, unpack_exp);
      wide_q     <= expand(mant_q, unpack_mantissa, unpack_exp);
      wide_width <= unpack_width;
      wide_last  <= unpack_last;
    end
  end

  // OUTPUT SAMPLE
  assign wide_advance = !bfp_pl_sample_valid || pl_bfp_sample_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bfp_pl_sample_valid <= 1'b0;
    else if (wide_advance) bfp_pl_sample_valid <= wide_valid;
  end

  always_ff @(posedge clk) begin
    if (wide_advance && wide_valid) begin
      bfp_pl_i           <= saturate(wide_i, wide_width);
      bfp_pl_q           <= saturate(wide_q, wide_width);
      bfp_pl_sample_last <= wide_last;
    end
  end

endmodule
