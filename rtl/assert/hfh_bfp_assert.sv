// Checks of the block-floating-point compressor streams.
module hfh_bfp_assert
  import hfh_pkg::*;
#(
    parameter int unsigned BUF_W   = 768,
    parameter int unsigned ACC_W   = 768,
    parameter int unsigned PENDING = 32    // descriptors out whose data has not left
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,
    input logic                      dm_cp_desc_valid,
    input logic                      cp_dm_desc_ready,
    input hfh_ul_pick_t              dm_cp_desc,
    input logic                      dm_cp_data_valid,
    input logic                      cp_dm_data_ready,
    input hfh_msg_beat_t             dm_cp_data,
    input logic                      cp_pk_desc_valid,
    input logic                      pk_cp_desc_ready,
    input hfh_ul_pick_t              cp_pk_desc,
    input logic                      cp_pk_data_valid,
    input logic                      pk_cp_data_ready,
    input hfh_msg_beat_t             cp_pk_data,
    input logic          [BUF_W-1:0] buf_bits,
    input logic          [      6:0] buf_fill,          // bytes
    input logic          [ACC_W-1:0] acc_bits,
    input logic          [      7:0] acc_fill
);

  // RESET AND CLEAR
  // Checked from the second edge of a reset, because a reset that is low from time zero reaches
  // the flops in simulation only at the first edge.
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !cp_dm_desc_ready && !cp_dm_data_ready
                                                        && !cp_pk_desc_valid && !cp_pk_data_valid)
  else $error("compressor stream active while rst_n is low");

  a_idle_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !cp_dm_desc_ready && !cp_dm_data_ready)
  else $error("compressor accepts input during a clear");

  // HANDSHAKES
  a_out_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    cp_pk_desc_valid && !pk_cp_desc_ready |=> cp_pk_desc_valid && $stable(
      cp_pk_desc
  ))
  else $error("output descriptor withdrawn or changed while ready was low");

  a_out_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    cp_pk_data_valid && !pk_cp_data_ready |=> cp_pk_data_valid && $stable(
      cp_pk_data
  ))
  else $error("output beat withdrawn or changed while ready was low");

  a_in_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    dm_cp_desc_valid && !cp_dm_desc_ready |=> dm_cp_desc_valid && $stable(
      dm_cp_desc
  ))
  else $error("input descriptor withdrawn or changed while ready was low");

  a_in_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    dm_cp_data_valid && !cp_dm_data_ready |=> dm_cp_data_valid && $stable(
      dm_cp_data
  ))
  else $error("input beat withdrawn or changed while ready was low");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cp_dm_desc_ready, cp_dm_data_ready, cp_pk_desc_valid, cp_pk_data_valid}
  ))
  else $error("compressor handshake unknown");

  // Every beat but the last of a message is full, and a last beat holds 1 to 32 bytes.
  a_out_beat_size :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    cp_pk_data_valid |-> (cp_pk_data.last ? (cp_pk_data.nbytes inside {[6'd1 : 6'd32]})
                                          : (cp_pk_data.nbytes == 6'd32)))
  else $error("output beat size %0d, last %0b", cp_pk_data.nbytes, cp_pk_data.last);

  // ZERO ABOVE FILL
  a_buf_clean :
  assert property (@(posedge clk) disable iff (!rst_n) (buf_bits >> {buf_fill, 3'b000}) == '0)
  else $error("input buffer bits set above its fill of %0d", buf_fill);

  a_acc_clean :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_bits >> {acc_fill, 3'b000}) == '0)
  else $error("accumulator bits set above its fill of %0d bytes", acc_fill);

  // BYTES PER MESSAGE
  // The descriptors taken in are queued here with their data_bytes, and each message's
  // output bytes are counted against the oldest.
  logic        [MSG_BYTE_W-1:0] pending_bytes [PENDING];
  int unsigned                  pending_head;
  int unsigned                  pending_count;
  int unsigned                  seen_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      pending_head  <= 0;
      pending_count <= 0;
      seen_bytes    <= 0;
    end else begin
      int unsigned count;
      int unsigned beat_bytes;
      count = pending_count;
      beat_bytes = 32'(cp_pk_data.nbytes);
      if (cp_pk_data_valid && pk_cp_data_ready) begin
        if (count == 0) begin
          $error("output beat without a descriptor ahead of it");
        end else if (cp_pk_data.last) begin
          if (seen_bytes + beat_bytes != 32'(pending_bytes[pending_head])) begin
            $error("message of %0d bytes, descriptor gives %0d", seen_bytes + beat_bytes,
                   pending_bytes[pending_head]);
          end
          pending_head <= (pending_head + 1) % PENDING;
          count = count - 1;
          seen_bytes <= 0;
        end else begin
          seen_bytes <= seen_bytes + beat_bytes;
        end
      end
      if (dm_cp_desc_valid && cp_dm_desc_ready) begin
        if (count == PENDING) $error("more than %0d descriptors ahead of their data", PENDING);
        pending_bytes[(pending_head+pending_count)%PENDING] <= dm_cp_desc.data_bytes;
        count = count + 1;
      end
      pending_count <= count;
    end
  end

  // COVERAGE
  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) cp_pk_data_valid && !pk_cp_data_ready);

  c_in_stall :
  cover property (@(posedge clk) disable iff (!rst_n) dm_cp_data_valid && !cp_dm_data_ready);

endmodule

bind hfh_bfp_compress hfh_bfp_assert #(
    .BUF_W(BUF_W),
    .ACC_W(ACC_W)
) u_assert (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (regs_ul_clear),
    .dm_cp_desc_valid(dm_cp_desc_valid),
    .cp_dm_desc_ready(cp_dm_desc_ready),
    .dm_cp_desc      (dm_cp_desc),
    .dm_cp_data_valid(dm_cp_data_valid),
    .cp_dm_data_ready(cp_dm_data_ready),
    .dm_cp_data      (dm_cp_data),
    .cp_pk_desc_valid(cp_pk_desc_valid),
    .pk_cp_desc_ready(pk_cp_desc_ready),
    .cp_pk_desc      (cp_pk_desc),
    .cp_pk_data_valid(cp_pk_data_valid),
    .pk_cp_data_ready(pk_cp_data_ready),
    .cp_pk_data      (cp_pk_data),
    .buf_bits        (buf_bits),
    .buf_fill        (buf_fill),
    .acc_bits        (acc_bits),
    .acc_fill        (acc_fill)
);
