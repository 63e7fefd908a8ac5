// Playout stage that joins compressed pieces in order and decompresses and places them per lane.
module hfh_playout_expand
  import hfh_pkg::*;
  import hfh_playout_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LANE PIECES, NOT YET PLACED
    input  logic           [PL_LANES-1:0] ln_ex_valid,
    input  hfh_pl_placed_t [PL_LANES-1:0] ln_ex_piece,
    output logic           [PL_LANES-1:0] ex_ln_pop,

    // PLACED PIECES
    output logic           [PL_LANES-1:0] ex_mg_valid,
    output hfh_pl_placed_t [PL_LANES-1:0] ex_mg_placed,
    input  logic           [PL_LANES-1:0] mg_ex_pop
);

  localparam int unsigned END_W = 10;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned ADVANCE_W = 9;  // samples of a container, up to 384

  typedef struct packed {
    logic                      last;
    logic [PORT_W-1:0]         port;
    logic [FB_SLOT_W-1:0]      slot;
    logic                      compressed;
    logic [BFP_WINDOW_W-1:0]   window;      // from the first played sample on
    logic [BLOCK_POS_W-1:0]    first_pos;
    logic [2:0][BFP_EXP_W-1:0] exponents;   // its block's and the next two
    logic [COUNT_W-1:0]        samples;     // played
    logic [WIDTH_W-1:0]        mantissa;
    logic [WIDTH_W-1:0]        width;
    logic [BF_BIT_W-1:0]       dst_base;
    logic [ADVANCE_W-1:0]      advance;     // samples placed after dst_base
    logic [PIECE_LEN_W-1:0]    len;
  } entry_t;

  // Stream state between two pieces of a compressed container
  typedef struct packed {
    logic [BFP_CARRY_W-1:0] tail;      // newest stream bits, newest on top
    logic [BFP_EXP_W-1:0]   exponent;  // of the newest exponent byte
    logic [BF_BIT_W-1:0]    dst_base;
    logic [ADVANCE_W-1:0]   advance;
  } link_state_t;

  typedef struct packed {
    entry_t             entry;
    link_state_t        state;
    logic               table_write;
    logic [COUNT_W-1:0] count;          // whole samples, skipped ones included
    logic [END_W-1:0]   left;           // bits of the unfinished item
    logic               need_exponent;  // and it is an exponent byte
  } link_result_t;

  // LINK
  // Samples and exponent bytes can straddle pieces, and the pieces of one
  // container alternate between the lanes, so the carried bits, the exponent
  // and the output position are passed on here in piece order, two pieces
  // per cycle. The lanes have already found each piece's place in its block
  // from the piece alone, so only the shift by the piece length and a few
  // multiplexers lie between the two links. The output position is kept as a
  // base and a sample count, which the decode stage multiplies out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic link_result_t link(input link_state_t state_in, input hfh_pl_placed_t piece,
                                        input logic [BFP_EXP_W-1:0] kept_exponent);
    link_result_t                                    result;
    link_state_t                                     state;
    hfh_pl_link_t                                    position;
    logic         [     BFP_WINDOW_W-1:0]            stream;  // carried bits, then the piece
    logic         [        BFP_EXP_W-1:0]            lead_byte;
    logic         [        BFP_EXP_W-1:0]            first_byte;
    logic         [        BFP_EXP_W-1:0]            second_byte;
    logic         [            END_W-1:0]            fill;
    logic         [            END_W-1:0]            lead;
    logic         [            END_W-1:0]            twice;  // 2M
    logic         [BFP_PIECE_SAMPLES-1:0][END_W-1:0] ends;
    logic         [          COUNT_W-1:0]            count;
    logic         [          COUNT_W-1:0]            skipped;
    logic         [            END_W-1:0]            next_start;
    logic         [        BLOCK_POS_W:0]            next_pos;
    logic                                            next_exponent;
    logic                                            exponent_done;

    position = piece.link;
    state = state_in;
    if (piece.bfp.first) begin
      state.exponent = kept_exponent;
      state.dst_base = piece.dst_bit;
      state.advance  = '0;
    end

    // Exponent bytes
    stream = {piece.data[ROW_W-1:0], state_in.tail};
    lead_byte = BFP_EXP_W'(stream >> (BLOCK_BIT_W'(BFP_CARRY_W) - BLOCK_BIT_W'(position.carry_bits)));
    first_byte = BFP_EXP_W'(stream >> position.first_index);
    second_byte = BFP_EXP_W'(stream >> position.second_index);

    // Sample ends, with one exponent byte before every block start
    fill = END_W'(position.carry_bits) + END_W'(piece.len);
    lead = position.need_exponent ? END_W'(4'd8) : '0;
    twice = END_W'(piece.bfp.mantissa) << 1;
    count = '0;
    for (int unsigned index = 0; index < BFP_PIECE_SAMPLES; index++) begin
      logic [BLOCK_POS_W:0] block_index;
      block_index = (BLOCK_POS_W + 1)'(position.block_pos) + (BLOCK_POS_W + 1)'(index);
      ends[index] = lead + twice * END_W'(index + 1) +
          ((block_index >= (BLOCK_POS_W + 1)'(4'd12)) ? END_W'(4'd8) : '0) +
          ((block_index >= (BLOCK_POS_W + 1)'(5'd24)) ? END_W'(4'd8) : '0);
      if (ends[index] <= fill) begin
        count = COUNT_W'(index + 1);
      end
    end
    skipped = (COUNT_W'(position.skip) < count) ? COUNT_W'(position.skip) : count;

    // Unfinished item, which the next piece's lane must have found too
    next_start = (count == '0) ? '0 : ends[count-1'b1];
    next_pos = (BLOCK_POS_W + 1)'(position.block_pos) + (BLOCK_POS_W + 1)'(count);
    next_exponent = (count == '0) ? position.need_exponent :
        ((next_pos == (BLOCK_POS_W + 1)'(4'd12)) || (next_pos == (BLOCK_POS_W + 1)'(5'd24)));
    exponent_done = next_exponent && (next_start + END_W'(4'd8) <= fill);

    result.entry = '0;
    result.entry.last = piece.last;
    result.entry.port = piece.port;
    result.entry.slot = piece.slot;
    result.entry.compressed = piece.bfp.compressed;
    result.entry.window = stream >> position.start;
    result.entry.first_pos = position.block_pos + position.skip;
    result.entry.exponents = {
      second_byte, first_byte, position.need_exponent ? lead_byte : state.exponent
    };
    result.entry.samples = count - skipped;
    result.entry.mantissa = piece.bfp.mantissa;
    result.entry.width = piece.bfp.width;
    result.entry.dst_base = state.dst_base;
    result.entry.advance = state.advance;
    result.entry.len = piece.len;
    result.count = count;
    result.left = fill - next_start - (exponent_done ? END_W'(4'd8) : '0);
    result.need_exponent = next_exponent && !exponent_done;

    result.state = state;
    result.state.tail = BFP_CARRY_W'({piece.data[ROW_W-1:0], state_in.tail} >> piece.len);
    if (position.complete[2]) begin
      result.state.exponent = second_byte;
    end else if (position.complete[1]) begin
      result.state.exponent = first_byte;
    end else if (position.complete[0]) begin
      result.state.exponent = lead_byte;
    end
    result.state.advance = state.advance + ADVANCE_W'(count - skipped);
    result.table_write   = piece.bfp.closing;

    if (piece.last || !piece.bfp.compressed) begin
      result.entry.dst_base = piece.dst_bit;
      result.entry.advance  = '0;
      result.state          = state_in;
      result.table_write    = 1'b0;
    end
    link = result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // IN-ORDER INTAKE
  logic                        order_q;  // lane holding the next piece
  link_state_t                 state_q;
  logic         [PL_LANES-1:0] link_valid_q;
  entry_t       [PL_LANES-1:0] link_q;
  logic         [PL_LANES-1:0] out_valid_q;
  logic         [PL_LANES-1:0] link_move;
  logic         [PL_LANES-1:0] link_free;
  // The sample counts and unfinished items go to the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  link_result_t                first_result;
  link_result_t                second_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        first_take;
  logic                        second_take;

  assign first_take   = ln_ex_valid[order_q] && link_free[order_q];
  assign second_take  = first_take && ln_ex_valid[!order_q] && link_free[!order_q];

  assign ex_ln_pop[0] = order_q ? second_take : first_take;
  assign ex_ln_pop[1] = order_q ? first_take : second_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q      <= 1'b0;
      state_q      <= '0;
      link_valid_q <= '0;
    end else begin
      if (first_take && !second_take) begin
        order_q <= !order_q;
      end
      if (second_take) begin
        state_q <= second_result.state;
      end else if (first_take) begin
        state_q <= first_result.state;
      end
      for (int unsigned lane = 0; lane < PL_LANES; lane++) begin
        if ((first_take && (order_q == 1'(lane))) || (second_take && (order_q != 1'(lane)))) begin
          link_valid_q[lane] <= 1'b1;
        end else if (link_move[lane]) begin
          link_valid_q[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) begin
      link_q[order_q] <= first_result.entry;
    end
    if (second_take) begin
      link_q[!order_q] <= second_result.entry;
    end
  end

  // EXPONENT TABLE
  // Each container leaves the exponent of its last block for the flow's
  // next BF. Two containers can end in one cycle, so the table is kept in
  // flops with two write ports rather than in a RAM. The first piece of a
  // container reads it here, in piece order, and not when the walker meets
  // the entry, because a port's next job can pass the walker before its
  // previous one reaches this stage. A job's last piece always lies between
  // two containers of one flow, so a read never needs a write of its own cycle.
  logic [NUM_FLOWS-1:0][BFP_EXP_W-1:0] exponent_q;

  assign first_result = link(state_q, ln_ex_piece[order_q], exponent_q[ln_ex_piece[order_q].flow]);
  assign second_result = link(
      first_result.state, ln_ex_piece[!order_q], exponent_q[ln_ex_piece[!order_q].flow]
  );

  always_ff @(posedge clk) begin
    if (first_take && first_result.table_write) begin
      exponent_q[ln_ex_piece[order_q].flow] <= first_result.state.exponent;
    end
    if (second_take && second_result.table_write) begin
      exponent_q[ln_ex_piece[!order_q].flow] <= second_result.state.exponent;
    end
  end

  // DECOMPRESS
  // The decompressed piece is registered before it is placed, so the sample fields and the
  // placing shift are not in one cycle.
  typedef struct packed {
    logic                   last;
    logic [PORT_W-1:0]      port;
    logic [FB_SLOT_W-1:0]   slot;
    logic [BF_BIT_W-1:0]    dst_bit;
    logic [PIECE_LEN_W-1:0] length;
    logic [ROW_W-1:0]       bits;
  } decoded_t;

  logic     [PL_LANES-1:0] entry_valid_q;
  decoded_t [PL_LANES-1:0] entry_q;
  logic     [PL_LANES-1:0] entry_move;
  logic     [PL_LANES-1:0] entry_free;

  always_comb begin
    for (int unsigned lane = 0; lane < PL_LANES; lane++) begin
      entry_move[lane] = entry_valid_q[lane] && (!out_valid_q[lane] || mg_ex_pop[lane]);
      entry_free[lane] = !entry_valid_q[lane] || entry_move[lane];
      link_move[lane]  = link_valid_q[lane] && entry_free[lane];
      link_free[lane]  = !link_valid_q[lane] || link_move[lane];
    end
  end

  for (genvar lane = 0; lane < PL_LANES; lane++) begin : g_decode
    logic     [ROW_W-1:0] samples;
    decoded_t             decoded;

    hfh_bfp_decompress u_decompress (
        .window   (link_q[lane].window),
        .first_pos(link_q[lane].first_pos),
        .exponents(link_q[lane].exponents),
        .samples  (link_q[lane].samples),
        .mantissa (link_q[lane].mantissa),
        .width    (link_q[lane].width),
        .iq       (samples)
    );

    always_comb begin
      decoded.last = link_q[lane].last;
      decoded.port = link_q[lane].port;
      decoded.slot = link_q[lane].slot;
      decoded.dst_bit = link_q[lane].dst_base +
          BF_BIT_W'(link_q[lane].advance) * (BF_BIT_W'(link_q[lane].width) << 1);
      if (link_q[lane].compressed) begin
        decoded.bits = samples;
        decoded.length = PIECE_LEN_W'(link_q[lane].samples) * (PIECE_LEN_W'(link_q[lane].width) << 1);
      end else begin
        decoded.bits   = link_q[lane].window[ROW_W-1:0];
        decoded.length = link_q[lane].len;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[lane] <= 1'b0;
      end else if (link_move[lane]) begin
        entry_valid_q[lane] <= 1'b1;
      end else if (entry_move[lane]) begin
        entry_valid_q[lane] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (link_move[lane]) begin
        entry_q[lane] <= decoded;
      end
    end
  end

  // PLACE
  hfh_pl_placed_t [PL_LANES-1:0] out_q;

  for (genvar lane = 0; lane < PL_LANES; lane++) begin : g_lane
    logic           [ROW_BIT_W:0] end_bit;
    hfh_pl_placed_t               placed;

    always_comb begin
      end_bit     = (ROW_BIT_W + 1)'(entry_q[lane].dst_bit[ROW_BIT_W-1:0]) + entry_q[lane].length;
      placed      = '0;
      placed.last = entry_q[lane].last;
      placed.port = entry_q[lane].port;
      placed.slot = entry_q[lane].slot;
      if (!entry_q[lane].last) begin
        placed.row  = entry_q[lane].dst_bit[BF_BIT_W-1:ROW_BIT_W];
        placed.span = (end_bit > (ROW_BIT_W + 1)'(ROW_W));
        placed.data = {{ROW_W{1'b0}}, entry_q[lane].bits} << entry_q[lane].dst_bit[ROW_BIT_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q[lane] <= 1'b0;
      end else if (entry_move[lane]) begin
        out_valid_q[lane] <= 1'b1;
      end else if (mg_ex_pop[lane]) begin
        out_valid_q[lane] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (entry_move[lane]) begin
        out_q[lane] <= placed;
      end
    end
  end

  assign ex_mg_valid  = out_valid_q;
  assign ex_mg_placed = out_q;

endmodule
