// Checks of the playout decompressors and the in-order link in front of them.
module hfh_bfp_decompress_assert
  import hfh_pkg::*;
  import hfh_playout_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic           [PL_LANES-1:0]      ex_mg_valid,
    input logic           [PL_LANES-1:0]      mg_ex_pop,
    input hfh_pl_placed_t [PL_LANES-1:0]      ex_mg_placed,
    input logic           [PL_LANES-1:0]      ln_ex_valid,
    input logic           [PL_LANES-1:0]      ex_ln_pop,
    input logic                               first_take,
    input logic                               first_compressed,
    input logic           [         4:0]      first_count,        // whole samples in the piece
    input logic           [         9:0]      first_left,         // unfinished bits after it
    input logic                               first_need,         // unfinished exponent byte
    input logic                               second_take,
    input logic                               second_compressed,
    input logic           [         4:0]      second_count,
    input logic           [         9:0]      second_left,
    input logic                               second_first,       // first piece of its container
    input hfh_pl_link_t                       second_link,
    input logic           [PL_LANES-1:0]      entry_valid,
    input logic           [PL_LANES-1:0]      entry_compressed,
    input logic           [PL_LANES-1:0][4:0] entry_samples,
    input logic           [PL_LANES-1:0][4:0] entry_width
);

  // HANDSHAKES
  for (genvar lane = 0; lane < PL_LANES; lane++) begin : g_lane
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) mg_ex_pop[lane] |-> ex_mg_valid[lane])
    else $error("merger popped an empty decompressor");

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      ex_mg_valid[lane] && !mg_ex_pop[lane] |=> ex_mg_valid[lane] && $stable(
        ex_mg_placed[lane]
    ))
    else $error("decompressor output changed before it was taken");

    a_lane_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) ex_ln_pop[lane] |-> ln_ex_valid[lane])
    else $error("decompressor took from an empty lane");

    // The played samples of a piece fit the two BF rows that a placed piece
    // can touch.
    a_output_bits :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid[lane] && entry_compressed[lane] |->
        (11'(entry_samples[lane]) * (11'(entry_width[lane]) << 1) <=
         11'(ROW_W)))
    else $error("decompressed piece wider than a row");
  end

  // LINK
  // A piece never ends more samples than a decompressor has lanes.
  a_first_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_take && first_compressed |-> first_count <= 5'(BFP_PIECE_SAMPLES))
  else $error("piece with more samples than a decompressor takes");

  a_second_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    second_take && second_compressed |-> second_count <= 5'(BFP_PIECE_SAMPLES))
  else $error("piece with more samples than a decompressor takes");

  a_first_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_take && first_compressed |-> first_left <= 10'(BFP_CARRY_W))
  else $error("unfinished item longer than the carry");

  a_second_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
    second_take && second_compressed |-> second_left <= 10'(BFP_CARRY_W))
  else $error("unfinished item longer than the carry");

  // The lanes place each piece in its block from the cutter's offset alone,
  // which must agree with what the piece before it left unfinished.
  a_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    second_take && first_compressed && second_compressed && !second_first |->
      (10'(second_link.carry_bits) == first_left) && (second_link.need_exponent == first_need))
  else $error("piece position differs from the unfinished item before it");

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) second_take |-> first_take)
  else $error("second piece taken without the first");

endmodule

bind hfh_playout_expand hfh_bfp_decompress_assert u_assert (
    .clk              (clk),
    .rst_n            (rst_n),
    .ex_mg_valid      (ex_mg_valid),
    .mg_ex_pop        (mg_ex_pop),
    .ex_mg_placed     (ex_mg_placed),
    .ln_ex_valid      (ln_ex_valid),
    .ex_ln_pop        (ex_ln_pop),
    .first_take       (first_take),
    .first_compressed (ln_ex_piece[order_q].bfp.compressed && !ln_ex_piece[order_q].last),
    .first_count      (first_result.count),
    .first_left       (first_result.left),
    .first_need       (first_result.need_exponent),
    .second_take      (second_take),
    .second_compressed(ln_ex_piece[!order_q].bfp.compressed && !ln_ex_piece[!order_q].last),
    .second_count     (second_result.count),
    .second_left      (second_result.left),
    .second_first     (ln_ex_piece[!order_q].bfp.first),
    .second_link      (ln_ex_piece[!order_q].link),
    .entry_valid      (link_valid_q),
    .entry_compressed ({link_q[1].compressed, link_q[0].compressed}),
    .entry_samples    ({link_q[1].samples, link_q[0].samples}),
    .entry_width      ({link_q[1].width, link_q[0].width})
);
