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
    input  logic           [PL_LANES-1:0] mg_ex_pop,

    // EXPONENT TABLE
    input  logic                 wk_tb_rd_req,
    input  logic [   FLOW_W-1:0] wk_tb_rd_flow,
    output logic [BFP_EXP_W-1:0] tb_wk_rd_exponent
);

  localparam int unsigned END_W = 10;
  localparam int unsigned FILL_W = 9;
  localparam int unsigned CARRY_CNT_W = 5;

  // Stream position between two pieces of a compressed container
  typedef struct packed {
    logic [BLOCK_POS_W-1:0] block_pos;
    logic                   need_exponent;
    logic [CARRY_CNT_W-1:0] carry_bits;
    logic [BFP_CARRY_W-1:0] tail;           // newest stream bits, newest on top
    logic [BFP_EXP_W-1:0]   exponent;
    logic [BLOCK_POS_W-1:0] skip;
    logic [BF_BIT_W-1:0]    out_bit;
    logic [4:0]             advance;        // samples not yet added to out_bit
  } link_state_t;

  typedef struct packed {
    logic                    last;
    logic [PORT_W-1:0]       port;
    logic [FB_SLOT_W-1:0]    slot;
    logic                    compressed;
    logic [BFP_WINDOW_W-1:0] window;
    logic [BLOCK_POS_W-1:0]  block_pos;
    logic                    lead_exponent;
    logic [BFP_EXP_W-1:0]    exponent;
    logic [4:0]              samples;
    logic [BLOCK_POS_W-1:0]  skip;
    logic [WIDTH_W-1:0]      mantissa;
    logic [WIDTH_W-1:0]      width;
    logic [BF_BIT_W-1:0]     dst_bit;
    logic [PIECE_LEN_W-1:0]  len;
  } entry_t;

  typedef struct packed {
    entry_t           entry;
    link_state_t      state;
    logic             table_write;
    logic [END_W-1:0] left;         // bits of the unfinished item
  } link_result_t;

  // LINK
  // Samples and exponent bytes can straddle pieces, and the pieces of one
  // container alternate between the lanes, so the stream position is
  // carried here in piece order, two pieces per cycle.
  //
  // Two links in series miss the clock if each ends in the carry shift and
  // the output position's multiply-add. So the state keeps the newest stream
  // bits, which depend on piece lengths only, and the position still to be
  // advanced, and the next link finishes both. That link's piece is of the
  // same container and width unless it is a first piece.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic link_result_t link(input link_state_t state_in, input hfh_pl_placed_t piece);
    link_result_t                                    result;
    link_state_t                                     state;
    logic         [     BFP_WINDOW_W-1:0]            window;
    logic         [      BFP_CARRY_W-1:0]            carry;
    logic         [           FILL_W-1:0]            fill;
    logic         [            END_W-1:0]            lead;
    logic         [            END_W-1:0]            twice;  // 2M
    logic         [BFP_PIECE_SAMPLES-1:0][END_W-1:0] ends;
    logic         [                  4:0]            count;
    logic         [            END_W-1:0]            next_start;
    logic         [        BLOCK_POS_W:0]            next_pos;
    logic                                            next_exponent;
    logic                                            exponent_done;
    logic         [            END_W-1:0]            consumed;
    logic         [            END_W-1:0]            first_boundary;
    logic         [            END_W-1:0]            second_boundary;
    logic         [      BLOCK_POS_W-1:0]            skipped;

    state = state_in;
    if (piece.bfp.first) begin
      state.block_pos     = piece.bfp.block_pos;
      state.need_exponent = (piece.bfp.block_pos == '0);
      state.carry_bits    = '0;
      state.exponent      = piece.bfp.exponent;
      state.skip          = piece.bfp.skip;
      state.out_bit       = piece.dst_bit;
      state.advance       = '0;
    end

    // Unfinished item and output position left by the previous piece
    carry = state.tail >> (CARRY_CNT_W'(BFP_CARRY_W) - state.carry_bits);
    state.out_bit = state.out_bit + BF_BIT_W'(state.advance) * (BF_BIT_W'(piece.bfp.width) << 1);

    window = BFP_WINDOW_W'(carry) | (BFP_WINDOW_W'(piece.data[ROW_W-1:0]) << state.carry_bits);
    fill = FILL_W'(state.carry_bits) + FILL_W'(piece.len);
    lead = state.need_exponent ? END_W'(4'd8) : '0;
    twice = END_W'(piece.bfp.mantissa) << 1;

    // Sample ends, with one exponent byte before every block start
    count = '0;
    for (int unsigned index = 0; index < BFP_PIECE_SAMPLES; index++) begin
      logic [BLOCK_POS_W:0] position;
      position = (BLOCK_POS_W + 1)'(state.block_pos) + (BLOCK_POS_W + 1)'(index);
      ends[index] = lead + twice * END_W'(index + 1) +
          ((position >= (BLOCK_POS_W + 1)'(4'd12)) ? END_W'(4'd8) : '0) +
          ((position >= (BLOCK_POS_W + 1)'(5'd24)) ? END_W'(4'd8) : '0);
      if (ends[index] <= END_W'(fill)) begin
        count = 5'(index + 1);
      end
    end

    // Item after the last whole sample
    next_start = (count == '0) ? '0 : ends[count-1'b1];
    next_pos = (BLOCK_POS_W + 1)'(state.block_pos) + (BLOCK_POS_W + 1)'(count);
    next_exponent = (count == '0) ? state.need_exponent :
        ((next_pos == (BLOCK_POS_W + 1)'(4'd12)) || (next_pos == (BLOCK_POS_W + 1)'(5'd24)));
    exponent_done = next_exponent && (next_start + END_W'(4'd8) <= END_W'(fill));
    consumed = next_start + (exponent_done ? END_W'(4'd8) : '0);

    // Exponent bytes inside the window
    first_boundary = lead + twice * END_W'(5'd12 - 5'(state.block_pos));
    second_boundary = first_boundary + END_W'(4'd8) + twice * END_W'(4'd12);

    skipped = (5'(state.skip) < count) ? state.skip : BLOCK_POS_W'(count);

    result.entry = '0;
    result.entry.last = piece.last;
    result.entry.port = piece.port;
    result.entry.slot = piece.slot;
    result.entry.compressed = piece.bfp.compressed;
    result.entry.window = window;
    result.entry.block_pos = state.block_pos;
    result.entry.lead_exponent = state.need_exponent;
    result.entry.exponent = state.need_exponent ? window[BFP_EXP_W-1:0] : state.exponent;
    result.entry.samples = count;
    result.entry.skip = skipped;
    result.entry.mantissa = piece.bfp.mantissa;
    result.entry.width = piece.bfp.width;
    result.entry.dst_bit = state.out_bit;
    result.entry.len = piece.len;

    result.state = state;
    if (next_pos >= (BLOCK_POS_W + 1)'(5'd24)) begin
      result.state.block_pos = BLOCK_POS_W'(next_pos - (BLOCK_POS_W + 1)'(5'd24));
    end else if (next_pos >= (BLOCK_POS_W + 1)'(4'd12)) begin
      result.state.block_pos = BLOCK_POS_W'(next_pos - (BLOCK_POS_W + 1)'(4'd12));
    end else begin
      result.state.block_pos = BLOCK_POS_W'(next_pos);
    end
    result.state.need_exponent = next_exponent && !exponent_done;
    result.left = END_W'(fill) - consumed;
    result.state.carry_bits = CARRY_CNT_W'(result.left);
    result.state.tail = BFP_CARRY_W'({piece.data[ROW_W-1:0], state_in.tail} >> piece.len);
    if (second_boundary + END_W'(4'd8) <= END_W'(fill)) begin
      result.state.exponent = BFP_EXP_W'(window >> second_boundary);
    end else if (first_boundary + END_W'(4'd8) <= END_W'(fill)) begin
      result.state.exponent = BFP_EXP_W'(window >> first_boundary);
    end else if (state.need_exponent && (fill >= FILL_W'(4'd8))) begin
      result.state.exponent = window[BFP_EXP_W-1:0];
    end
    result.state.skip = state.skip - skipped;
    result.state.advance = 5'(count) - 5'(skipped);
    result.table_write = piece.bfp.closing;

    if (piece.last || !piece.bfp.compressed) begin
      result.entry.window = BFP_WINDOW_W'(piece.data[ROW_W-1:0]);
      result.entry.dst_bit = piece.dst_bit;
      result.state = state_in;
      result.table_write = 1'b0;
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
  // The unfinished bit counts go to the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  link_result_t                first_result;
  link_result_t                second_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        first_take;
  logic                        second_take;

  assign first_result  = link(state_q, ln_ex_piece[order_q]);
  assign second_result = link(first_result.state, ln_ex_piece[!order_q]);
  assign first_take    = ln_ex_valid[order_q] && link_free[order_q];
  assign second_take   = first_take && ln_ex_valid[!order_q] && link_free[!order_q];

  assign ex_ln_pop[0]  = order_q ? second_take : first_take;
  assign ex_ln_pop[1]  = order_q ? first_take : second_take;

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
  // flops with two write ports rather than in a RAM.
  logic [NUM_FLOWS-1:0][BFP_EXP_W-1:0] exponent_q;

  always_ff @(posedge clk) begin
    if (first_take && first_result.table_write) begin
      exponent_q[ln_ex_piece[order_q].flow] <= first_result.state.exponent;
    end
    if (second_take && second_result.table_write) begin
      exponent_q[ln_ex_piece[!order_q].flow] <= second_result.state.exponent;
    end
    if (wk_tb_rd_req) begin
      tb_wk_rd_exponent <= exponent_q[wk_tb_rd_flow];
    end
  end

  // DECOMPRESS
  // The decompressed piece is registered before it is placed, because the window shift, the
  // sample fields and the placing shift in one cycle missed the clock margin.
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
        .window       (link_q[lane].window),
        .block_pos    (link_q[lane].block_pos),
        .lead_exponent(link_q[lane].lead_exponent),
        .exponent     (link_q[lane].exponent),
        .samples      (link_q[lane].samples),
        .skip         (link_q[lane].skip),
        .mantissa     (link_q[lane].mantissa),
        .width        (link_q[lane].width),
        .iq           (samples)
    );

    always_comb begin
      decoded.last    = link_q[lane].last;
      decoded.port    = link_q[lane].port;
      decoded.slot    = link_q[lane].slot;
      decoded.dst_bit = link_q[lane].dst_bit;
      if (link_q[lane].compressed) begin
        decoded.bits = samples;
        decoded.length = PIECE_LEN_W'(5'(link_q[lane].samples) - 5'(link_q[lane].skip)) *
                         (PIECE_LEN_W'(link_q[lane].width) << 1);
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
