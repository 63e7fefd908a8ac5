// Checks of the uplink container demapper.
module hfh_ul_demapper_assert
  import hfh_pkg::*;
#(
    parameter int unsigned MSG_ENTRIES = 16,
    parameter int unsigned RSP_DEPTH = 8,
    localparam int unsigned NUM_LANES = 2,
    localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH) + 1,
    localparam int unsigned PTR_W = $clog2(MSG_ENTRIES) + 1
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          regs_ul_clear,
    input logic                                          sch_dm_pick_valid,
    input logic                                          dm_sch_pick_ready,
    input hfh_ul_pick_t                                  sch_dm_pick,
    input logic           [NUM_LANES-1:0]                dm_pb_rd_valid,
    input logic           [NUM_LANES-1:0]                pb_dm_rd_ready,
    input hfh_pool_addr_t [NUM_LANES-1:0]                dm_pb_rd_addr,
    input logic           [NUM_LANES-1:0]                pb_dm_rd_rsp_valid,
    input logic                                          dm_pk_desc_valid,
    input logic                                          pk_dm_desc_ready,
    input hfh_ul_pick_t                                  dm_pk_desc,
    input logic                                          dm_pk_data_valid,
    input logic                                          pk_dm_data_ready,
    input hfh_msg_beat_t                                 dm_pk_data,
    input logic                                          dm_tn_rd_valid,
    input logic                                          tn_dm_rd_ready,
    input logic           [   PORT_W-1:0]                dm_tn_rd_port,
    input logic                                          tn_dm_data_valid,
    input logic                                          dm_tn_data_ready,
    input logic           [          6:0]                iq_outstanding,
    input logic           [          5:0]                open_count,
    input logic                                          dm_sch_idle,
    input logic           [    PTR_W-1:0]                held,
    input logic           [NUM_LANES-1:0][RSP_CNT_W-1:0] lane_rsp_count,
    input logic           [NUM_LANES-1:0][RSP_CNT_W-1:0] lane_wait_count,
    input logic           [NUM_LANES-1:0][RSP_CNT_W-1:0] lane_reserved,
    input logic           [NUM_LANES-1:0][  RSP_CNT_W:0] lane_in_flight,
    input logic           [NUM_LANES-1:0]                lane_assemble_valid,
    input logic           [NUM_LANES-1:0][          1:0] lane_out_count,
    input logic           [NUM_LANES-1:0]                lane_out_pop,
    input logic           [          9:0]                appender_fill
);

  // HANDSHAKES
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    dm_pk_desc_valid && !pk_dm_desc_ready |=> dm_pk_desc_valid && $stable(
      dm_pk_desc
  ))
  else $error("descriptor withdrawn or changed before it was taken");

  a_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    dm_pk_data_valid && !pk_dm_data_ready |=> dm_pk_data_valid && $stable(
      dm_pk_data
  ))
  else $error("data beat withdrawn or changed before it was taken");

  a_beat_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    dm_pk_data_valid |-> (dm_pk_data.nbytes != '0) && (dm_pk_data.nbytes <= 6'd32)
                         && (dm_pk_data.last || (dm_pk_data.nbytes == 6'd32)))
  else $error("beat size outside 1 to 32 or short before the last beat");

  a_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= PTR_W'(MSG_ENTRIES))
  else $error("message table overflow");

  a_pick_taken_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_dm_pick_valid && dm_sch_pick_ready |-> held < PTR_W'(MSG_ENTRIES));

  // LANES
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
      dm_pb_rd_valid[lane] && !pb_dm_rd_ready[lane] |=> dm_pb_rd_valid[lane]
                                                        && $stable(
        dm_pb_rd_addr[lane]
    ))
    else $error("pool read withdrawn or changed before it was taken");

    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
      pb_dm_rd_rsp_valid[lane] |-> lane_in_flight[lane] != '0)
    else $error("pool response without a read in flight");

    a_rsp_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_reserved[lane] <= RSP_CNT_W'(RSP_DEPTH)
      && lane_rsp_count[lane] <= lane_reserved[lane]
      && lane_wait_count[lane] <= lane_reserved[lane])
    else $error("lane response or wait FIFO overflow");

    // The macro read data lasts one cycle, so an assembled piece must always find room.
    a_piece_room :
    assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
      lane_assemble_valid[lane] |-> (lane_out_count[lane] < 2'd2) || lane_out_pop[lane])
    else $error("lane piece assembled without room in its output FIFO");
  end

  // CONTROL-WORD DATA
  a_cw_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    dm_tn_rd_valid && !tn_dm_rd_ready |=> dm_tn_rd_valid && $stable(
      dm_tn_rd_port
  ))
  else $error("control-word request withdrawn or changed before it was taken");

  a_cw_data_routed :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    tn_dm_data_valid && dm_tn_data_ready |-> dm_pk_data_valid && pk_dm_data_ready)
  else $error("control-word beat taken without passing it on");

  // The IQ message count that orders control-word data wraps at 128
  a_iq_order_range :
  assert property (@(posedge clk) disable iff (!rst_n) iq_outstanding < 7'd64)
  else $error("too many IQ messages between pick and data for the order count");

  // The open count that feeds the scheduler's idle flag never wraps
  a_open_range :
  assert property (@(posedge clk) disable iff (!rst_n) open_count != 6'h3f)
  else $error("open message count at its top value");

  a_idle_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    sch_dm_pick_valid && dm_sch_pick_ready |=> !dm_sch_idle)
  else $error("idle flag high in the cycle after a pick was accepted");

  a_appender_fill :
  assert property (@(posedge clk) disable iff (!rst_n) appender_fill <= 10'd768)
  else $error("appender accumulator overflow");

  // DATA LENGTH
  // Every message carries exactly the data bytes its descriptor announces. Messages leave the
  // table before their data, so the record is deeper than the table.
  localparam int unsigned RECORD_DEPTH = 64;
  localparam int unsigned RECORD_W = $clog2(RECORD_DEPTH) + 1;

  logic [MSG_BYTE_W-1:0] expect_bytes[RECORD_DEPTH];
  logic [  RECORD_W-1:0] expect_wr;
  logic [  RECORD_W-1:0] expect_rd;
  logic [MSG_BYTE_W-1:0] seen_bytes;
  logic [MSG_BYTE_W-1:0] seen_total;

  assign seen_total = seen_bytes + MSG_BYTE_W'(dm_pk_data.nbytes);

  // The demapper sends the containers as they are, compressed or not, and control words
  // as the tunnel gives them
  logic [MSG_BYTE_W+5:0] pick_raw_bits;
  logic [MSG_BYTE_W-1:0] pick_raw_bytes;

  assign pick_raw_bits  = ((MSG_BYTE_W + 6)'(sch_dm_pick.width) * (MSG_BYTE_W + 6)'(sch_dm_pick.samples))
                          << (sch_dm_pick.n_log2 + 3'd1);
  assign pick_raw_bytes = sch_dm_pick.cw ? sch_dm_pick.data_bytes
                                        : MSG_BYTE_W'((pick_raw_bits + (MSG_BYTE_W + 6)'(7)) >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_wr  <= '0;
      expect_rd  <= '0;
      seen_bytes <= '0;
    end else if (regs_ul_clear) begin
      expect_wr  <= '0;
      expect_rd  <= '0;
      seen_bytes <= '0;
    end else begin
      if (sch_dm_pick_valid && dm_sch_pick_ready) begin
        expect_bytes[expect_wr[RECORD_W-2:0]] <= pick_raw_bytes;
        expect_wr <= expect_wr + 1'b1;
      end
      if (dm_pk_data_valid && pk_dm_data_ready) begin
        seen_bytes <= dm_pk_data.last ? '0 : seen_total;
        if (dm_pk_data.last) begin
          expect_rd <= expect_rd + 1'b1;
        end
      end
    end
  end

  a_message_length :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    dm_pk_data_valid && pk_dm_data_ready && dm_pk_data.last
    |-> (expect_rd != expect_wr) && (seen_total == expect_bytes[expect_rd[RECORD_W-2:0]]))
  else $error("message data length differs from its descriptor");

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    (expect_wr - expect_rd) <= RECORD_W'(RECORD_DEPTH))
  else $error("length record of the checker overflowed");

endmodule

bind hfh_ul_demapper hfh_ul_demapper_assert #(
    .MSG_ENTRIES(MSG_ENTRIES),
    .RSP_DEPTH  (RSP_DEPTH)
) u_assert (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_ul_clear      (regs_ul_clear),
    .sch_dm_pick_valid  (sch_dm_pick_valid),
    .dm_sch_pick_ready  (dm_sch_pick_ready),
    .sch_dm_pick        (sch_dm_pick),
    .dm_pb_rd_valid     (dm_pb_rd_valid),
    .pb_dm_rd_ready     (pb_dm_rd_ready),
    .dm_pb_rd_addr      (dm_pb_rd_addr),
    .pb_dm_rd_rsp_valid (pb_dm_rd_rsp_valid),
    .dm_pk_desc_valid   (dm_pk_desc_valid),
    .pk_dm_desc_ready   (pk_dm_desc_ready),
    .dm_pk_desc         (dm_pk_desc),
    .dm_pk_data_valid   (dm_pk_data_valid),
    .pk_dm_data_ready   (pk_dm_data_ready),
    .dm_pk_data         (dm_pk_data),
    .dm_tn_rd_valid     (dm_tn_rd_valid),
    .tn_dm_rd_ready     (tn_dm_rd_ready),
    .dm_tn_rd_port      (dm_tn_rd_port),
    .tn_dm_data_valid   (tn_dm_data_valid),
    .dm_tn_data_ready   (dm_tn_data_ready),
    .iq_outstanding     (iq_accepted - iq_sent),
    .open_count         (open_count),
    .dm_sch_idle        (dm_sch_idle),
    .held               (held),
    .lane_rsp_count     ({g_lane[1].u_lane.rsp_count, g_lane[0].u_lane.rsp_count}),
    .lane_wait_count    ({g_lane[1].u_lane.wait_count, g_lane[0].u_lane.wait_count}),
    .lane_reserved      ({g_lane[1].u_lane.reserved_rows, g_lane[0].u_lane.reserved_rows}),
    .lane_in_flight     ({g_lane[1].u_lane.in_flight, g_lane[0].u_lane.in_flight}),
    .lane_assemble_valid({g_lane[1].u_lane.assemble_valid, g_lane[0].u_lane.assemble_valid}),
    .lane_out_count     ({g_lane[1].u_lane.out_count, g_lane[0].u_lane.out_count}),
    .lane_out_pop       ({g_lane[1].u_lane.out_pop, g_lane[0].u_lane.out_pop}),
    .appender_fill      (u_appender.fill)
);
