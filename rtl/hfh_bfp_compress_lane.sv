// Block-floating-point compressor lane, one block of up to 12 samples per cycle.
module hfh_bfp_compress_lane
  import hfh_pkg::*;
#(
    parameter  int unsigned SAMPLE_W    = 20,                          // widest w taken
    parameter  int unsigned MANT_W      = 16,                          // widest M taken
    parameter  int unsigned TAG_W       = 1,
    localparam int unsigned BLOCK_W     = 2 * BFP_BLOCK * SAMPLE_W,
    localparam int unsigned PACKED_W    = 8 + 2 * BFP_BLOCK * MANT_W,
    localparam int unsigned COUNT_W     = 4,
    localparam int unsigned PACK_LEN_W  = 9,
    localparam int unsigned HELD_BYTE_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic advance, // whole lane moves together

    // BLOCK IN, SAMPLE S AT BIT 2WS
    input logic               ext_lane_valid,
    input logic [BLOCK_W-1:0] ext_lane_bits,
    input logic [WIDTH_W-1:0] ext_lane_width,
    input logic [WIDTH_W-1:0] ext_lane_mantissa,
    input logic [COUNT_W-1:0] ext_lane_count,
    input logic [  TAG_W-1:0] ext_lane_tag,

    // PACKED BLOCK OUT, EXPONENT BYTE FIRST
    output logic                   lane_acc_valid,
    output logic [   PACKED_W-1:0] lane_acc_bits,
    output logic [ PACK_LEN_W-1:0] lane_acc_len,    // bits, a whole number of bytes
    output logic [      TAG_W-1:0] lane_acc_tag,
    output logic                   lane_busy,
    output logic [HELD_BYTE_W-1:0] lane_held_bytes  // packed bytes in the stages, rounded
);

  localparam int unsigned MIN_W = 8;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned VALUES = 2 * BFP_BLOCK;  // I and Q of every sample
  localparam int unsigned BITLEN_W = 5;
  localparam int unsigned WIDE_W = SAMPLE_W + 1;
  localparam int unsigned THERM_W = 15;  // exponents 0 to 15

  typedef logic [SAMPLE_W-1:0] value_t;

  function automatic logic [BITLEN_W-1:0] bit_length(input value_t value);
    bit_length = '0;
    for (int unsigned b = 0; b < SAMPLE_W; b++) begin
      if (value[b]) bit_length = BITLEN_W'(b + 1);
    end
  endfunction

  // Smallest exponent for one value, from the exponent at which its truncation fits. Rounding
  // carries a positive value whose top M bits are all ones into one more step, and pulls a
  // negative value just past the range back by one step. magnitude is the value, or its one's
  // complement when negative.
  function automatic logic [EXP_W-1:0] value_exponent(input value_t magnitude, input logic negative,
                                                      input logic [WIDTH_W-1:0] mantissa);
    logic [BITLEN_W-1:0] length;
    logic [BITLEN_W-1:0] floor_exp;
    logic [    MANT_W:0] window;
    logic [SAMPLE_W-1:0] low_mask;
    logic [  MANT_W-1:0] ones;
    logic                carry;
    logic                shrink;
    length = bit_length(magnitude);
    floor_exp = (length > BITLEN_W'(mantissa - 1'b1)) ? length - BITLEN_W'(mantissa - 1'b1) : '0;
    window = (MANT_W + 1)'({magnitude, 1'b0} >> (floor_exp - 1'b1));
    low_mask = ~({SAMPLE_W{1'b1}} << (floor_exp - BITLEN_W'(2'd2)));
    ones = ~({MANT_W{1'b1}} << mantissa);
    carry = !negative && (floor_exp != '0) && (&(window[MANT_W:1] | ~ones));
    shrink = negative && (floor_exp >= BITLEN_W'(2'd3)) && ((window[MANT_W-1:0] & ones) == '0)
        && ((~magnitude & low_mask) != '0);
    value_exponent = EXP_W'(floor_exp + BITLEN_W'(carry) - BITLEN_W'(shrink));
  endfunction

  // UNPACK
  logic                    a_valid;
  value_t [    VALUES-1:0] a_value;
  logic   [   WIDTH_W-1:0] a_mantissa;
  logic   [PACK_LEN_W-1:0] a_len;
  logic   [     TAG_W-1:0] a_tag;
  value_t [    VALUES-1:0] unpacked;
  logic   [PACK_LEN_W-1:0] mantissa_bits;

  // Bits of sample s are picked for every legal w, then sign extended to SAMPLE_W. Samples
  // past the count are zero, so they neither raise the exponent nor show in the output.
  value_t [    VALUES-1:0] width_unpacked[MIN_W:SAMPLE_W];

  for (genvar width = MIN_W; width <= SAMPLE_W; width++) begin : g_unpack
    for (genvar value = 0; value < VALUES; value++) begin : g_value
      for (genvar b = 0; b < SAMPLE_W; b++) begin : g_bit
        assign width_unpacked[width][value][b] =
            ext_lane_bits[2*width*(value/2)+2*((b < width) ? b : width-1)+(value%2)];
      end
    end
  end

  always_comb begin
    unpacked = '0;
    for (int unsigned width = MIN_W; width <= SAMPLE_W; width++) begin
      for (int unsigned value = 0; value < VALUES; value++) begin
        unpacked[value] = unpacked[value]
            | (width_unpacked[width][value] & {SAMPLE_W{ext_lane_width == WIDTH_W'(width)}});
      end
    end
    for (int unsigned value = 0; value < VALUES; value++) begin
      if (COUNT_W'(value / 2) >= ext_lane_count) unpacked[value] = '0;
    end
  end

  assign mantissa_bits = PACK_LEN_W'(ext_lane_count) * PACK_LEN_W'({ext_lane_mantissa, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else if (clear) a_valid <= 1'b0;
    else if (advance) a_valid <= ext_lane_valid;
  end

  always_ff @(posedge clk) begin
    if (advance && ext_lane_valid) begin
      a_value    <= unpacked;
      a_mantissa <= ext_lane_mantissa;
      a_len      <= PACK_LEN_W'(4'd8) + ((mantissa_bits + PACK_LEN_W'(3'd7)) & ~PACK_LEN_W'(3'd7));
      a_tag      <= ext_lane_tag;
    end
  end

  // VALUE EXPONENTS
  logic                    b_valid;
  value_t [    VALUES-1:0] b_value;
  logic   [     EXP_W-1:0] b_exp      [VALUES];
  logic   [   WIDTH_W-1:0] b_mantissa;
  logic   [PACK_LEN_W-1:0] b_len;
  logic   [     TAG_W-1:0] b_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid <= 1'b0;
    else if (clear) b_valid <= 1'b0;
    else if (advance) b_valid <= a_valid;
  end

  always_ff @(posedge clk) begin
    if (advance && a_valid) begin
      for (int unsigned value = 0; value < VALUES; value++) begin
        b_exp[value] <= value_exponent(
            a_value[value] ^ {SAMPLE_W{a_value[value][SAMPLE_W-1]}},
            a_value[value][SAMPLE_W-1],
            a_mantissa
        );
      end
      b_value    <= a_value;
      b_mantissa <= a_mantissa;
      b_len      <= a_len;
      b_tag      <= a_tag;
    end
  end

  // BLOCK EXPONENT AND ROUNDING ADD
  // The maximum is taken as an OR of thermometer codes (bit k set for an exponent above k), which
  // is a few gate levels deep where a chain of 24 compares would not meet the clock. The half
  // step is the top bit of the code and the bias of a negative value the bits below it.
  logic                  c_valid;
  logic [    WIDE_W-1:0] c_wide      [VALUES];
  logic [     EXP_W-1:0] c_exp;
  logic [   WIDTH_W-1:0] c_mantissa;
  logic [PACK_LEN_W-1:0] c_len;
  logic [     TAG_W-1:0] c_tag;
  logic [     EXP_W-1:0] block_exp;
  logic [   THERM_W-1:0] block_therm;
  logic [   THERM_W-1:0] half_onehot;
  logic [    WIDE_W-1:0] half;
  logic [    WIDE_W-1:0] half_less;

  always_comb begin
    block_therm = '0;
    for (int unsigned value = 0; value < VALUES; value++) begin
      for (int unsigned k = 0; k < THERM_W; k++) begin
        block_therm[k] = block_therm[k] | (b_exp[value] > EXP_W'(k));
      end
    end
    half_onehot = block_therm & ~(block_therm >> 1);
    block_exp   = '0;
    for (int unsigned k = 0; k < THERM_W; k++) begin
      for (int unsigned b = 0; b < EXP_W; b++) begin
        if (((k + 1) >> b) % 2 == 1) block_exp[b] = block_exp[b] | half_onehot[k];
      end
    end
    half = WIDE_W'(half_onehot);
    half_less = WIDE_W'(block_therm >> 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c_valid <= 1'b0;
    else if (clear) c_valid <= 1'b0;
    else if (advance) c_valid <= b_valid;
  end

  // Negative values take one less than the half step, so ties round away from zero.
  always_ff @(posedge clk) begin
    if (advance && b_valid) begin
      for (int unsigned value = 0; value < VALUES; value++) begin
        c_wide[value] <= {b_value[value][SAMPLE_W-1], b_value[value]}
                         + (b_value[value][SAMPLE_W-1] ? half_less : half);
      end
      c_exp      <= block_exp;
      c_mantissa <= b_mantissa;
      c_len      <= b_len;
      c_tag      <= b_tag;
    end
  end

  // SHIFT AND PACK
  logic [PACKED_W-1:0] packed_bits;
  logic [  MANT_W-1:0] mant           [      VALUES];
  logic [PACKED_W-1:0] mantissa_packed[MIN_W:MANT_W];

  always_comb begin
    for (int unsigned value = 0; value < VALUES; value++) begin
      mant[value] = MANT_W'(unsigned'($signed(c_wide[value]) >>> c_exp));
    end
  end

  for (genvar mantissa = MIN_W; mantissa <= MANT_W; mantissa++) begin : g_pack
    for (genvar position = 0; position < PACKED_W; position++) begin : g_bit
      if (position >= 8 && position < 8 + 2 * BFP_BLOCK * mantissa) begin : g_mantissa
        localparam int Offset = position - 8;
        localparam int Value = 2 * (Offset / (2 * mantissa)) + Offset % 2;
        localparam int Bit = (Offset % (2 * mantissa)) / 2;
        assign mantissa_packed[mantissa][position] = mant[Value][Bit];
      end else begin : g_zero
        assign mantissa_packed[mantissa][position] = 1'b0;
      end
    end
  end

  always_comb begin
    packed_bits = '0;
    for (int unsigned mantissa = MIN_W; mantissa <= MANT_W; mantissa++) begin
      packed_bits = packed_bits | (mantissa_packed[mantissa] & {PACKED_W{c_mantissa == WIDTH_W'(mantissa)}});
    end
    packed_bits[EXP_W-1:0] = c_exp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_acc_valid <= 1'b0;
    else if (clear) lane_acc_valid <= 1'b0;
    else if (advance) lane_acc_valid <= c_valid;
  end

  always_ff @(posedge clk) begin
    if (advance && c_valid) begin
      lane_acc_bits <= packed_bits;
      lane_acc_len  <= c_len;
      lane_acc_tag  <= c_tag;
    end
  end

  assign lane_busy = a_valid || b_valid || c_valid || lane_acc_valid;

  // A block that ends a message may leave a partly filled beat, so it counts a beat more.
  function automatic logic [HELD_BYTE_W-1:0] stage_bytes(
      input logic valid, input logic [PACK_LEN_W-1:0] len, input logic last);
    logic [HELD_BYTE_W-1:0] bytes;
    bytes = HELD_BYTE_W'(len >> 3) + (last ? HELD_BYTE_W'(ROW_BYTES - 1) : '0);
    stage_bytes = valid ? bytes : '0;
  endfunction

  assign lane_held_bytes = stage_bytes(
      a_valid, a_len, a_tag[0]
  ) + stage_bytes(
      b_valid, b_len, b_tag[0]
  ) + stage_bytes(
      c_valid, c_len, c_tag[0]
  ) + stage_bytes(
      lane_acc_valid, lane_acc_len, lane_acc_tag[0]
  );

endmodule
