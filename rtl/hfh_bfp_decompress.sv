// Block-floating-point decompressor of one playout lane, up to 16 samples of a piece per cycle.
module hfh_bfp_decompress
  import hfh_pkg::*;
  import hfh_playout_pkg::*;
(
    input  logic [BFP_WINDOW_W-1:0]                window,     // from the first played sample on
    input  logic [ BLOCK_POS_W-1:0]                first_pos,  // its index in its block
    input  logic [             2:0][BFP_EXP_W-1:0] exponents,  // its block's and the next two
    input  logic [             4:0]                samples,    // played
    input  logic [     WIDTH_W-1:0]                mantissa,
    input  logic [     WIDTH_W-1:0]                width,
    output logic [       ROW_W-1:0]                iq          // played samples from bit 0
);

  localparam int unsigned LANES = BFP_PIECE_SAMPLES;
  localparam int unsigned POS_W = 10;
  localparam int unsigned INDEX_W = $clog2(BFP_WINDOW_W);
  localparam int unsigned SAMPLE_W = 20;
  localparam int unsigned MIN_WIDTH = 8;
  localparam int unsigned WIDTHS = 13;
  localparam int unsigned MIN_MANTISSA = 8;
  localparam int unsigned MANTISSAS = 9;

  // EXPONENT BYTES REMOVED
  logic [       POS_W-1:0] boundary;  // first exponent byte in the window
  logic [       POS_W-1:0] second_boundary;
  logic [BFP_WINDOW_W-1:0] stream;

  assign boundary = POS_W'(5'd12 - 5'(first_pos)) * (POS_W'(mantissa) << 1);
  assign second_boundary = boundary + POS_W'(4'd8) + POS_W'(5'd24) * POS_W'(mantissa);

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < BFP_WINDOW_W; bit_index++) begin
      logic [POS_W:0] source;
      source = (POS_W + 1)'(bit_index);
      if (POS_W'(bit_index) >= boundary) begin
        source = source + (POS_W + 1)'(4'd8);
      end
      if (POS_W'(bit_index) >= second_boundary - POS_W'(4'd8)) begin
        source = source + (POS_W + 1)'(4'd8);
      end
      stream[bit_index] = (source < (POS_W + 1)'(BFP_WINDOW_W)) ? window[INDEX_W'(source)] : 1'b0;
    end
  end

  // SAMPLE VALUES
  // A value saturates when a bit of its mantissa at or above w - 1 - e differs from the sign,
  // or, when e is above w - 1, whenever it is not zero. The mask bit 16 marks that case. The
  // mask depends on the exponent only, so it is made once for each of the three exponents a
  // piece can use, and each value needs a 20-bit shift rather than a 32-bit one.
  logic [15:0] mantissa_mask;
  logic [15:0] sign_mask;
  logic [16:0] start_high;
  logic [16:0] first_high;
  logic [16:0] second_high;
  logic [SAMPLE_W-1:0] low_limit;  // most negative w-bit value

  assign mantissa_mask = 16'hFFFF >> (5'd16 - mantissa);
  assign sign_mask     = 16'h0001 << (mantissa - 1'b1);
  assign low_limit     = {SAMPLE_W{1'b1}} << (width - 1'b1);

  function automatic logic [16:0] high_mask(input logic [BFP_EXP_W-1:0] shift);
    logic signed [6:0] keep;  // w - 1 - e, bits below it are free
    keep = signed'(7'(width)) - 7'sd1 - signed'(7'(shift));
    if (keep < 0) high_mask = 17'h1FFFF;
    else if (keep > 7'sd15) high_mask = '0;
    else high_mask = {1'b0, 16'hFFFF << keep[3:0]};
  endfunction

  assign start_high  = high_mask(exponents[0]);
  assign first_high  = high_mask(exponents[1]);
  assign second_high = high_mask(exponents[2]);

  function automatic logic [SAMPLE_W-1:0] expand(
      input logic [15:0] bits, input logic [BFP_EXP_W-1:0] shift, input logic [16:0] high);
    logic                       sign;
    logic        [        15:0] extended;
    logic signed [SAMPLE_W-1:0] value;
    sign     = |(bits & sign_mask);
    extended = (bits & mantissa_mask) | (sign ? ~mantissa_mask : '0);
    value    = $signed({{(SAMPLE_W - 16) {extended[15]}}, extended}) <<< shift;
    if (((extended ^ {16{sign && !high[16]}}) & high[15:0]) != '0) begin
      value = sign ? $signed(low_limit) : $signed(~low_limit);
    end
    expand = $unsigned(value);
  endfunction

  logic [LANES-1:0][2*SAMPLE_W-1:0] pairs;  // I and Q bits interleaved

  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      logic [         31:0] field;
      logic [         15:0] i_bits;
      logic [         15:0] q_bits;
      logic [BLOCK_POS_W:0] position;
      logic [BFP_EXP_W-1:0] shift;
      logic [         16:0] high;
      logic [ SAMPLE_W-1:0] i_value;
      logic [ SAMPLE_W-1:0] q_value;

      field = '0;
      for (int unsigned choice = 0; choice < MANTISSAS; choice++) begin
        if (mantissa == WIDTH_W'(MIN_MANTISSA + choice)) begin
          field = 32'(stream >> (2 * (MIN_MANTISSA + choice) * index));
        end
      end
      for (int unsigned bit_index = 0; bit_index < 16; bit_index++) begin
        i_bits[bit_index] = field[2*bit_index];
        q_bits[bit_index] = field[2*bit_index+1];
      end

      position = (BLOCK_POS_W + 1)'(first_pos) + (BLOCK_POS_W + 1)'(index);
      if (position >= (BLOCK_POS_W + 1)'(5'd24)) begin
        shift = exponents[2];
        high  = second_high;
      end else if (position >= (BLOCK_POS_W + 1)'(4'd12)) begin
        shift = exponents[1];
        high  = first_high;
      end else begin
        shift = exponents[0];
        high  = start_high;
      end

      i_value = expand(i_bits, shift, high);
      q_value = expand(q_bits, shift, high);
      for (int unsigned bit_index = 0; bit_index < SAMPLE_W; bit_index++) begin
        pairs[index][2*bit_index]   = i_value[bit_index];
        pairs[index][2*bit_index+1] = q_value[bit_index];
      end
      if (5'(index) >= samples) begin
        pairs[index] = '0;
      end
    end
  end

  // CONTAINER BITS
  logic [WIDTHS-1:0][ROW_W-1:0] candidates;

  for (genvar choice = 0; choice < WIDTHS; choice++) begin : g_width
    localparam int unsigned PAIR_W = 2 * (MIN_WIDTH + choice);

    logic [ROW_W-1:0] joined;

    for (genvar index = 0; index < LANES; index++) begin : g_sample
      localparam int unsigned START = PAIR_W * $unsigned(index);

      if (START + PAIR_W <= ROW_W) begin : g_whole
        assign joined[START+:PAIR_W] = pairs[index][PAIR_W-1:0];
      end else if (START < ROW_W) begin : g_part
        assign joined[ROW_W-1:START] = pairs[index][ROW_W-START-1:0];
      end
    end

    if (PAIR_W * LANES < ROW_W) begin : g_short
      assign joined[ROW_W-1:PAIR_W*LANES] = '0;
    end

    assign candidates[choice] = joined;
  end

  always_comb begin
    iq = '0;
    for (int unsigned choice = 0; choice < WIDTHS; choice++) begin
      if (width == WIDTH_W'(MIN_WIDTH + choice)) begin
        iq = candidates[choice];
      end
    end
  end

endmodule
