// Block-floating-point compressor, one IQ sample per cycle in, 64-bit words out.
module hfh_bfp_compress
  import hfh_pkg::*;
#(
    localparam int unsigned SAMPLE_W = 20,
    localparam int unsigned MANT_W = 16,
    localparam int unsigned EXP_W = 4,
    localparam int unsigned BLOCK_SAMPLES = 12,
    localparam int unsigned INDEX_W = 4,
    localparam int unsigned WORD_W = 64,
    localparam int unsigned WORD_BYTES = 8,
    localparam int unsigned WORD_CNT_W = 4
) (
    input logic clk,
    input logic rst_n,

    // SAMPLES, LOW WIDTH BITS OF I AND Q
    input  logic                dm_bfp_valid,
    output logic                bfp_dm_ready,
    input  logic [SAMPLE_W-1:0] dm_bfp_i,
    input  logic [SAMPLE_W-1:0] dm_bfp_q,
    input  logic                dm_bfp_last,     // last sample of the message
    input  logic [ WIDTH_W-1:0] dm_bfp_width,    // w, 8 to 20
    input  logic [ WIDTH_W-1:0] dm_bfp_mantissa, // M, 8 to 16

    // COMPRESSED WORDS, BYTE 0 IN BITS 7:0
    output logic                  bfp_pk_valid,
    input  logic                  pk_bfp_ready,
    output logic [    WORD_W-1:0] bfp_pk_data,
    output logic [WORD_CNT_W-1:0] bfp_pk_bytes,  // 8 except on the last word
    output logic                  bfp_pk_last
);

  localparam int unsigned BITLEN_W = 5;
  localparam int unsigned CHUNK_W = 2 * MANT_W;
  localparam int unsigned PIECE_W = 8 + CHUNK_W;
  localparam int unsigned ACC_W = 128;
  localparam int unsigned FILL_W = 8;

  typedef struct packed {
    logic [SAMPLE_W-1:0] i;
    logic [SAMPLE_W-1:0] q;
  } iq_t;

  function automatic logic [BITLEN_W-1:0] bit_length(input logic [SAMPLE_W-1:0] value);
    bit_length = '0;
    for (int unsigned b = 0; b < SAMPLE_W; b++) begin
      if (value[b]) bit_length = BITLEN_W'(b + 1);
    end
  endfunction

  function automatic logic [SAMPLE_W:0] shift_right(input logic [SAMPLE_W:0] value,
                                                    input logic [EXP_W-1:0] exponent);
    shift_right = (value >> exponent) | (value[SAMPLE_W] ? ~({(SAMPLE_W + 1) {1'b1}} >> exponent) : '0);
  endfunction

  function automatic logic [MANT_W-1:0] mantissa_mask(input logic [WIDTH_W-1:0] mantissa);
    mantissa_mask = ~({MANT_W{1'b1}} << mantissa);
  endfunction

  function automatic logic [SAMPLE_W-1:0] sign_extend(input logic [SAMPLE_W-1:0] value,
                                                      input logic [WIDTH_W-1:0] width);
    logic sign;
    sign = value[width-1'b1];
    for (int unsigned b = 0; b < SAMPLE_W; b++) begin
      sign_extend[b] = (b < width) ? value[b] : sign;
    end
  endfunction

  // Smallest exponent at which the value rounds into a mantissa of the given width, found
  // from the exponent at which it fits when truncated. Rounding can carry a positive value
  // whose top mantissa bits and round bit are all ones, which takes one more step. It can
  // also pull a negative value just past the range back in, which allows one step less.
  function automatic logic [EXP_W-1:0] value_exponent(
      input logic [SAMPLE_W-1:0] magnitude, input logic negative, input logic [BITLEN_W-1:0] length,
      input logic [WIDTH_W-1:0] mantissa);
    logic [BITLEN_W-1:0] floor_exp;
    logic [    MANT_W:0] window;
    logic [SAMPLE_W-1:0] low_mask;
    logic [  MANT_W-1:0] ones;
    logic                carry;
    logic                shrink;
    floor_exp = (length > BITLEN_W'(mantissa - 1)) ? length - BITLEN_W'(mantissa - 1) : '0;
    window = (MANT_W + 1)'({magnitude, 1'b0} >> (floor_exp - 1));
    low_mask = ~({SAMPLE_W{1'b1}} << (floor_exp - 2));
    ones = mantissa_mask(mantissa);
    carry = !negative && floor_exp != 0 && (&(window[MANT_W:1] | ~ones));
    shrink = negative && floor_exp >= 3 && (window[MANT_W-1:0] & ones) == 0
        && (~magnitude & low_mask) != 0;
    value_exponent = EXP_W'(floor_exp + BITLEN_W'(carry) - BITLEN_W'(shrink));
  endfunction

  // INPUT STAGE
  logic in_valid;
  iq_t in_sample;
  logic in_last;
  logic [WIDTH_W-1:0] in_mantissa;
  logic in_advance;
  logic [SAMPLE_W-1:0] in_i_magnitude;  // value, or its complement when negative
  logic [SAMPLE_W-1:0] in_q_magnitude;

  // LENGTH STAGE
  logic len_valid;
  iq_t len_sample;
  logic len_last;
  logic [WIDTH_W-1:0] len_mantissa;
  logic [BITLEN_W-1:0] len_i_bits;
  logic [BITLEN_W-1:0] len_q_bits;
  logic [SAMPLE_W-1:0] len_i_magnitude;
  logic [SAMPLE_W-1:0] len_q_magnitude;
  logic len_advance;

  // BLOCK BANKS
  iq_t bank_sample[2][BLOCK_SAMPLES];
  logic [1:0] bank_full;
  logic [EXP_W-1:0] bank_exp[2];
  logic [INDEX_W-1:0] bank_count[2];
  logic [1:0] bank_last;
  logic [WIDTH_W-1:0] bank_mantissa[2];
  logic fill_bank;
  logic [INDEX_W-1:0] fill_index;
  logic [EXP_W-1:0] fill_exp;
  logic [EXP_W-1:0] sample_exp;
  logic fill_done;
  logic drain_bank;
  logic [INDEX_W-1:0] drain_index;
  logic drain_done;

  // QUANTIZE STAGES
  logic round_valid;
  logic [EXP_W-1:0] round_exp;
  logic [WIDTH_W-1:0] round_mantissa;
  logic round_first;
  logic round_last;
  logic round_advance;
  iq_t drain_sample;
  logic [SAMPLE_W-1:0] round_i_bias;
  logic [SAMPLE_W-1:0] round_q_bias;
  logic [SAMPLE_W:0] round_i_wide;
  logic [SAMPLE_W:0] round_q_wide;
  // The bits above the mantissa are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SAMPLE_W:0] shifted_i;
  logic [SAMPLE_W:0] shifted_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic piece_valid;
  logic [PIECE_W-1:0] piece_data;
  logic [5:0] piece_bits;
  logic piece_last;
  logic piece_take;
  logic [PIECE_W-1:0] chunk_next;
  logic [CHUNK_W-1:0] chunk_bits;
  logic [MANT_W-1:0] mant_i;
  logic [MANT_W-1:0] mant_q;
  logic [MANT_W-1:0] mant_mask;

  // PACKER
  logic [ACC_W-1:0] acc;
  logic [FILL_W-1:0] fill;
  logic flushing;
  logic emit;
  logic emit_last;
  logic [FILL_W-1:0] fill_kept;
  logic [FILL_W-1:0] fill_added;
  logic [FILL_W-1:0] fill_next;
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // INPUT REGISTER
  assign bfp_dm_ready = active && (!in_valid || in_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid <= 1'b0;
    else if (bfp_dm_ready) in_valid <= dm_bfp_valid;
  end

  always_ff @(posedge clk) begin
    if (bfp_dm_ready && dm_bfp_valid) begin
      in_sample.i <= sign_extend(dm_bfp_i, dm_bfp_width);
      in_sample.q <= sign_extend(dm_bfp_q, dm_bfp_width);
      in_last     <= dm_bfp_last;
      in_mantissa <= dm_bfp_mantissa;
    end
  end

  // SIGNIFICANT BITS
  assign in_advance = !len_valid || len_advance;
  assign in_i_magnitude = in_sample.i ^ {SAMPLE_W{in_sample.i[SAMPLE_W-1]}};
  assign in_q_magnitude = in_sample.q ^ {SAMPLE_W{in_sample.q[SAMPLE_W-1]}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) len_valid <= 1'b0;
    else if (in_advance) len_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_advance && in_valid) begin
      len_sample      <= in_sample;
      len_last        <= in_last;
      len_mantissa    <= in_mantissa;
      len_i_bits      <= bit_length(in_i_magnitude);
      len_q_bits      <= bit_length(in_q_magnitude);
      len_i_magnitude <= in_i_magnitude;
      len_q_magnitude <= in_q_magnitude;
    end
  end

  // BLOCK EXPONENT SEARCH
  always_comb begin
    logic [EXP_W-1:0] exp_i;
    logic [EXP_W-1:0] exp_q;
    exp_i = value_exponent(len_i_magnitude, len_sample.i[SAMPLE_W-1], len_i_bits, len_mantissa);
    exp_q = value_exponent(len_q_magnitude, len_sample.q[SAMPLE_W-1], len_q_bits, len_mantissa);
    sample_exp = (exp_i > exp_q) ? exp_i : exp_q;
    if (fill_index != 0 && fill_exp > sample_exp) sample_exp = fill_exp;
  end

  assign len_advance = !bank_full[fill_bank];
  assign fill_done = len_valid && len_advance
      && (len_last || fill_index == INDEX_W'(BLOCK_SAMPLES - 1));

  always_ff @(posedge clk) begin
    if (len_valid && len_advance) bank_sample[fill_bank][fill_index] <= len_sample;
    if (fill_done) begin
      bank_exp[fill_bank]      <= sample_exp;
      bank_count[fill_bank]    <= fill_index + 1'b1;
      bank_last[fill_bank]     <= len_last;
      bank_mantissa[fill_bank] <= len_mantissa;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank  <= 1'b0;
      fill_index <= '0;
      fill_exp   <= '0;
    end else if (len_valid && len_advance) begin
      fill_exp <= sample_exp;
      if (fill_done) begin
        fill_bank  <= !fill_bank;
        fill_index <= '0;
      end else begin
        fill_index <= fill_index + 1'b1;
      end
    end
  end

  // BANK OWNERSHIP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_full <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (fill_done && fill_bank == 1'(k)) bank_full[k] <= 1'b1;
        else if (drain_done && drain_bank == 1'(k)) bank_full[k] <= 1'b0;
      end
    end
  end

  // ROUNDING ADD
  // Negative values take one less than the half step, so ties round away from zero.
  assign round_advance = !piece_valid || piece_take;
  assign drain_done = bank_full[drain_bank] && round_advance
      && (drain_index + 1'b1 == bank_count[drain_bank]);
  assign drain_sample = bank_sample[drain_bank][drain_index];

  always_comb begin
    logic [SAMPLE_W-1:0] half;
    half = (bank_exp[drain_bank] == 0) ? '0 : SAMPLE_W'(1) << (bank_exp[drain_bank] - 1);
    round_i_bias = (half == 0) ? '0 : half - SAMPLE_W'(drain_sample.i[SAMPLE_W-1]);
    round_q_bias = (half == 0) ? '0 : half - SAMPLE_W'(drain_sample.q[SAMPLE_W-1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_bank  <= 1'b0;
      drain_index <= '0;
      round_valid <= 1'b0;
    end else if (round_advance) begin
      round_valid <= bank_full[drain_bank];
      if (drain_done) begin
        drain_bank  <= !drain_bank;
        drain_index <= '0;
      end else if (bank_full[drain_bank]) begin
        drain_index <= drain_index + 1'b1;
      end
    end
  end

  // The biased sum can carry one bit past the sample range, so it is kept one bit wider.
  always_ff @(posedge clk) begin
    if (round_advance && bank_full[drain_bank]) begin
      round_i_wide   <= {drain_sample.i[SAMPLE_W-1], drain_sample.i} + {1'b0, round_i_bias};
      round_q_wide   <= {drain_sample.q[SAMPLE_W-1], drain_sample.q} + {1'b0, round_q_bias};
      round_exp      <= bank_exp[drain_bank];
      round_mantissa <= bank_mantissa[drain_bank];
      round_first    <= drain_index == 0;
      round_last     <= bank_last[drain_bank] && drain_done;
    end
  end

  // MANTISSA PIECES
  always_comb begin
    mant_mask = mantissa_mask(round_mantissa);
    shifted_i = shift_right(round_i_wide, round_exp);
    shifted_q = shift_right(round_q_wide, round_exp);
    mant_i = MANT_W'(shifted_i) & mant_mask;
    mant_q = MANT_W'(shifted_q) & mant_mask;
    for (int unsigned b = 0; b < MANT_W; b++) begin
      chunk_bits[2*b]   = mant_i[b];
      chunk_bits[2*b+1] = mant_q[b];
    end
    chunk_next = round_first ? {chunk_bits, {(8 - EXP_W) {1'b0}}, round_exp} : PIECE_W'(chunk_bits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) piece_valid <= 1'b0;
    else if (round_advance) piece_valid <= round_valid;
  end

  always_ff @(posedge clk) begin
    if (round_advance && round_valid) begin
      piece_data <= chunk_next;
      piece_bits <= 6'(2 * round_mantissa) + (round_first ? 6'd8 : 6'd0);
      piece_last <= round_last;
    end
  end

  // WORD PACKER
  // Bits above fill stay zero, so the octet padding at the end of a message is only a
  // rounding of fill. A new message starts in the cycle that the last word of the
  // previous one leaves, so that it begins at byte 0 of a word.
  assign emit = (fill >= FILL_W'(WORD_W) || (flushing && fill != 0))
      && (!bfp_pk_valid || pk_bfp_ready);
  assign emit_last = flushing && fill <= FILL_W'(WORD_W);
  assign fill_kept = emit ? ((fill > FILL_W'(WORD_W)) ? fill - FILL_W'(WORD_W) : '0) : fill;
  assign piece_take = piece_valid && (!flushing || (emit && emit_last)) && fill_kept <= FILL_W'(ACC_W - PIECE_W);
  assign fill_added = fill_kept + (piece_take ? FILL_W'(piece_bits) : '0);
  assign fill_next = (piece_take && piece_last) ? ((fill_added + 8'd7) & 8'hf8) : fill_added;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc      <= '0;
      fill     <= '0;
      flushing <= 1'b0;
    end else begin
      acc  <= (emit ? acc >> WORD_W : acc) | (piece_take ? ACC_W'(piece_data) << fill_kept : '0);
      fill <= fill_next;
      if (piece_take && piece_last) flushing <= 1'b1;
      else if (emit && emit_last) flushing <= 1'b0;
    end
  end

  // OUTPUT WORD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bfp_pk_valid <= 1'b0;
    else if (emit) bfp_pk_valid <= 1'b1;
    else if (pk_bfp_ready) bfp_pk_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      bfp_pk_data  <= acc[WORD_W-1:0];
      bfp_pk_last  <= emit_last;
      bfp_pk_bytes <= emit_last ? WORD_CNT_W'(fill >> 3) : WORD_CNT_W'(WORD_BYTES);
    end
  end

endmodule
