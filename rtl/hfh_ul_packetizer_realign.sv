// Uplink packetizer byte realigner, packs frame chunks into full stream beats.
module hfh_ul_packetizer_realign
  import hfh_pkg::*;
#(
    parameter  int unsigned CHUNK_BYTES = 64,
    localparam int unsigned CHUNK_CNT_W = unsigned'($clog2(CHUNK_BYTES + 1)),
    localparam int unsigned BEAT_CNT_W  = 6,
    localparam int unsigned FILL_W      = unsigned'($clog2(CHUNK_BYTES + AXIS_BYTES + 1))
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // CHUNKS, BYTES 0 TO COUNT-1 FROM BIT 0
    input  logic                     bld_rea_chunk_valid,
    output logic                     rea_bld_chunk_ready,
    input  logic [8*CHUNK_BYTES-1:0] bld_rea_chunk_data,
    input  logic [  CHUNK_CNT_W-1:0] bld_rea_chunk_count,
    input  logic                     bld_rea_chunk_end,    // last chunk of a frame

    // BEATS
    output logic                  rea_fifo_beat_valid,
    input  logic                  fifo_rea_beat_ready,
    output logic [    AXIS_W-1:0] rea_fifo_beat_data,
    output logic [BEAT_CNT_W-1:0] rea_fifo_beat_nbytes,
    output logic                  rea_fifo_beat_last,

    output logic              rea_bld_empty,
    output logic [FILL_W-1:0] rea_bld_fill    // bytes held
);

  localparam int unsigned ACC_BYTES = CHUNK_BYTES + AXIS_BYTES;

  // ACCUMULATOR
  // Bytes above fill are kept at zero, so padding chunks only need a count.
  logic [8*ACC_BYTES-1:0] acc;
  logic [     FILL_W-1:0] fill;
  logic                   ending;  // acc holds the end of a frame
  logic                   emit_full;
  logic                   emit;
  logic [     FILL_W-1:0] remaining;
  logic [8*ACC_BYTES-1:0] acc_kept;
  logic                   accept;

  assign emit_full = fill >= FILL_W'(AXIS_BYTES);
  assign emit = !clear && fifo_rea_beat_ready && (emit_full || (ending && (fill != '0)));
  assign remaining = !emit ? fill : (emit_full ? fill - FILL_W'(AXIS_BYTES) : '0);
  assign acc_kept = !emit ? acc : (emit_full ? (acc >> AXIS_W) : '0);
  assign accept = !clear && bld_rea_chunk_valid
                  && ((remaining == '0) || (!ending && (remaining < FILL_W'(AXIS_BYTES))));

  assign rea_bld_chunk_ready = accept;
  assign rea_bld_empty = (fill == '0);
  assign rea_bld_fill = fill;

  assign rea_fifo_beat_valid = emit;
  assign rea_fifo_beat_data = acc[AXIS_W-1:0];
  assign rea_fifo_beat_nbytes = emit_full ? BEAT_CNT_W'(AXIS_BYTES) : BEAT_CNT_W'(fill);
  assign rea_fifo_beat_last = ending && (fill <= FILL_W'(AXIS_BYTES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc    <= '0;
      fill   <= '0;
      ending <= 1'b0;
    end else if (clear) begin
      acc    <= '0;
      fill   <= '0;
      ending <= 1'b0;
    end else if (emit || accept) begin
      if (accept) begin
        acc    <= acc_kept | ((8 * ACC_BYTES)'(bld_rea_chunk_data) << {remaining, 3'b000});
        fill   <= remaining + bld_rea_chunk_count;
        ending <= bld_rea_chunk_end;
      end else begin
        acc    <= acc_kept;
        fill   <= remaining;
        ending <= ending && (remaining != '0);
      end
    end
  end

endmodule
