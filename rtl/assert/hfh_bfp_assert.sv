// Checks of the block-floating-point compressor and decompressor streams.
module hfh_bfp_assert #(
    parameter int unsigned PAYLOAD_W = 64
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic                 in_ready,
    input logic                 out_valid,
    input logic                 out_ready,
    input logic [PAYLOAD_W-1:0] out_payload,
    input logic [          7:0] fill,
    input logic                 unit_ok       // invariant of the bound unit
);

  // RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("stream active while rst_n is low");

  // HANDSHAKES
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_payload
  ))
  else $error("output withdrawn or changed while ready was low");

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_ready))
  else $error("input ready unknown");

  // ACCUMULATOR
  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= 8'd128)
  else $error("bit accumulator overfilled");

  a_unit_ok :
  assert property (@(posedge clk) disable iff (!rst_n) unit_ok)
  else $error("unit invariant broken");

  // COVERAGE
  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready ##1 out_ready);

  c_in_stall :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

endmodule

// Every rounded mantissa fits its M bits, so the saturation the format allows never acts.
bind hfh_bfp_compress hfh_bfp_assert #(
    .PAYLOAD_W(69)
) u_assert (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(dm_bfp_valid),
    .in_ready(bfp_dm_ready),
    .out_valid(bfp_pk_valid),
    .out_ready(pk_bfp_ready),
    .out_payload({bfp_pk_data, bfp_pk_bytes, bfp_pk_last}),
    .fill(fill),
    .unit_ok(
        !round_valid || (
          ((shifted_i >> (round_mantissa - 1'b1)) == '0
            || (shifted_i >> (round_mantissa - 1'b1)) == ({21{1'b1}} >> (round_mantissa - 1'b1)))
          && ((shifted_q >> (round_mantissa - 1'b1)) == '0
            || (shifted_q >> (round_mantissa - 1'b1)) == ({21{1'b1}} >> (round_mantissa - 1'b1)))))
);

// A message must end in the word that holds its last sample.
bind hfh_bfp_decompress hfh_bfp_assert #(
    .PAYLOAD_W(41)
) u_assert (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (pl_bfp_valid),
    .in_ready   (bfp_pl_ready),
    .out_valid  (bfp_pl_sample_valid),
    .out_ready  (pl_bfp_sample_ready),
    .out_payload({bfp_pl_i, bfp_pl_q, bfp_pl_sample_last}),
    .fill       (fill),
    .unit_ok    (!consume_final || msg_last_seen)
);
