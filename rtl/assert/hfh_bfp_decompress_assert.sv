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
    input logic           [         9:0]      first_left,         // unfinished bits after the piece
    input logic                               second_take,
    input logic                               second_compressed,
    input logic           [         9:0]      second_left,
    input logic           [PL_LANES-1:0]      entry_valid,
    input logic           [PL_LANES-1:0]      entry_compressed,
    input logic           [PL_LANES-1:0][4:0] entry_samples,
    input logic           [PL_LANES-1:0][3:0] entry_skip,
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

    // A piece never holds more samples than the decompressor has lanes, and
    // its samples fit the two BF rows that a placed piece can touch.
    a_samples :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid[lane] && entry_compressed[lane] |->
        (entry_samples[lane] <= 5'(BFP_PIECE_SAMPLES)) && (5'(entry_skip[lane]) <= entry_samples[lane]))
    else $error("piece with more samples than a decompressor takes");

    a_output_bits :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid[lane] && entry_compressed[lane] |->
        (11'(entry_samples[lane] - 5'(entry_skip[lane])) * (11'(entry_width[lane]) << 1) <=
         11'(ROW_W)))
    else $error("decompressed piece wider than a row");
  end

  // LINK
  a_first_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_take && first_compressed |-> first_left <= 10'(BFP_CARRY_W))
  else $error("unfinished item longer than the carry");

  a_second_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
    second_take && second_compressed |-> second_left <= 10'(BFP_CARRY_W))
  else $error("unfinished item longer than the carry");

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
    .first_left       (first_result.left),
    .second_take      (second_take),
    .second_compressed(ln_ex_piece[!order_q].bfp.compressed && !ln_ex_piece[!order_q].last),
    .second_left      (second_result.left),
    .entry_valid      (link_valid_q),
    .entry_compressed ({link_q[1].compressed, link_q[0].compressed}),
    .entry_samples    ({link_q[1].samples, link_q[0].samples}),
    .entry_skip       ({link_q[1].skip, link_q[0].skip}),
    .entry_width      ({link_q[1].width, link_q[0].width})
);
