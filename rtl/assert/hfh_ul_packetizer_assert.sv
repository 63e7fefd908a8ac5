// Checks of the uplink packetizer.
module hfh_ul_packetizer_assert
  import hfh_pkg::*;
#(
    parameter int unsigned FRAME_FIFO_DEPTH = 288,
    parameter int unsigned FRAME_QUEUE_DEPTH = 32,
    parameter int unsigned DESC_DEPTH = 4,
    parameter int unsigned TAG_DEPTH = 128,
    localparam int unsigned TAG_CNT_W = $clog2(TAG_DEPTH) + 1,
    localparam int unsigned FIFO_CNT_W = $clog2(FRAME_FIFO_DEPTH) + 1,
    localparam int unsigned QUEUE_CNT_W = $clog2(FRAME_QUEUE_DEPTH) + 1,
    localparam int unsigned DESC_CNT_W = $clog2(DESC_DEPTH) + 1,
    localparam int unsigned LEN_W = MSG_BYTE_W + 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            regs_ul_clear,
    input logic          [FRAME_LEN_W-1:0] max_data_field,
    input logic                            dm_pk_desc_valid,
    input logic                            pk_dm_desc_ready,
    input logic                            dm_pk_data_valid,
    input logic                            pk_dm_data_ready,
    input logic          [            5:0] data_nbytes,
    input logic                            hfh_mac_tx_tvalid,
    input logic                            mac_hfh_tx_tready,
    input logic          [     AXIS_W-1:0] hfh_mac_tx_tdata,
    input logic          [AXIS_KEEP_W-1:0] hfh_mac_tx_tkeep,
    input logic                            hfh_mac_tx_tlast,
    input logic                            pk_regs_idle,
    input logic          [ DESC_CNT_W-1:0] desc_count,
    input logic                            header_step,
    input logic          [ FIFO_CNT_W-1:0] fifo_count,
    input logic          [ FIFO_CNT_W-1:0] frame_beats,
    input logic          [QUEUE_CNT_W-1:0] queue_count,
    input logic          [            6:0] frame_msgs,
    input logic          [      LEN_W-1:0] frame_len,
    input logic          [        LEN_W:0] next_end,
    input logic                            concat,
    input logic          [            1:0] bld_state,
    input logic          [            5:0] prefix_bytes,
    input logic          [      LEN_W-1:0] eth_bytes,
    input logic                            fifo_write,
    input logic                            beat_last,
    input logic          [ FIFO_CNT_W-1:0] frame_base,
    input logic          [            6:0] realign_fill,
    input logic                            global_sent_valid,
    input logic          [  TAG_CNT_W-1:0] tag_count,
    input logic          [  TAG_CNT_W-1:0] tag_stored,
    input logic          [            1:0] tag_buf_count,
    input logic                            tag_read_q,
    input logic                            tag_pop,
    input logic          [ FIFO_CNT_W-1:0] tag_beat,
    input logic          [  UL_TICK_W-1:0] tag_deadline,
    input logic          [  UL_TICK_W-1:0] tag_tick,
    input logic                            header_cw,
    input logic          [  UL_TICK_W-1:0] sch_pk_tick,
    input hfh_flow_evt_t                   flow_sent_evt,
    input hfh_flow_evt_t                   deadline_evt,
    input logic                            regs_pk_evt_ready
);

  // DEADLINE TAGS
  // Every tag is in the RAM, on its way out of it, or in the two flops ahead of it
  a_tag_count :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    (tag_count <= TAG_CNT_W'(TAG_DEPTH)) && (tag_buf_count <= 2'd2)
    && (tag_count == tag_stored + TAG_CNT_W'(tag_buf_count) + TAG_CNT_W'(tag_read_q)))
  else $error("deadline tag count out of step");

  // TICK OF EACH JUDGED TAG
  // The checker keeps the tick and cycle of the last 1,024 beats taken, indexed like the tag
  // beats. A judged tag must use the tick of its own beat and be judged within JUDGE_DELAY
  // cycles of it. The counters refuse a tag at most once for each register read of their RAM,
  // which comes at most one cycle in five, so every tag is judged within 161 cycles.
  localparam int unsigned BEAT_HISTORY = 1 << FIFO_CNT_W;
  localparam int unsigned JUDGE_DELAY = (5 * TAG_DEPTH + 3) / 4 + 1;

  int unsigned                  checker_cycle;
  int unsigned                  beats_taken;  // since the last clear
  logic        [ UL_TICK_W-1:0] taken_tick                           [BEAT_HISTORY];
  int unsigned                  taken_cycle                          [BEAT_HISTORY];
  logic        [FIFO_CNT_W-1:0] beat_age;
  logic                         beat_known;
  logic        [ UL_TICK_W-1:0] beat_tick;
  int unsigned                  beat_cycle;
  logic        [ UL_TICK_W-1:0] late_by;
  logic                         expect_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_cycle <= 0;
    end else begin
      checker_cycle <= checker_cycle + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_taken <= 0;
    end else if (regs_ul_clear) begin
      beats_taken <= 0;
    end else if (hfh_mac_tx_tvalid && mac_hfh_tx_tready) begin
      beats_taken <= beats_taken + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !regs_ul_clear && hfh_mac_tx_tvalid && mac_hfh_tx_tready) begin
      taken_tick[beats_taken%BEAT_HISTORY]  <= sch_pk_tick;
      taken_cycle[beats_taken%BEAT_HISTORY] <= checker_cycle;
    end
  end

  assign beat_age    = FIFO_CNT_W'(beats_taken) - tag_beat;
  assign beat_known  = (beat_age != '0) && (int'(beat_age) <= beats_taken);
  assign beat_tick   = taken_tick[tag_beat];
  assign beat_cycle  = taken_cycle[tag_beat];
  assign late_by     = beat_tick - tag_deadline;
  assign expect_late = (late_by != '0) && !late_by[UL_TICK_W-1];

  a_tag_tick :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    tag_pop |-> beat_known && (tag_tick == beat_tick))
  else
    $error(
        "deadline tag judged against tick %0d, its beat was taken in tick %0d", tag_tick, beat_tick
    );

  a_judge_delay :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    tag_pop |-> checker_cycle - beat_cycle <= JUDGE_DELAY)
  else $error("deadline tag judged %0d cycles after its beat", checker_cycle - beat_cycle);

  // One SENT event per judged tag, with DEADLINE for the same flow when late
  a_judge_events :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    tag_pop |=> flow_sent_evt.valid && (flow_sent_evt.id == CNT_UL_SENT)
                && (deadline_evt.valid == $past(
      expect_late
  )) && (!deadline_evt.valid ||
         ((deadline_evt.id == CNT_UL_DEADLINE) && (deadline_evt.flow == flow_sent_evt.flow))))
  else $error("judged tag without its SENT event or with a wrong DEADLINE event");

  a_events_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
    flow_sent_evt.valid || deadline_evt.valid |-> $past(
      tag_pop
  ))
  else $error("SENT or DEADLINE event without a judged tag");

  a_judge_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_pop |-> regs_pk_evt_ready)
  else $error("deadline tag judged while the counters had no room");

  // AXI4-STREAM
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hfh_mac_tx_tvalid && !mac_hfh_tx_tready |=> hfh_mac_tx_tvalid
                                                && $stable(
      hfh_mac_tx_tdata
  ) && $stable(
      hfh_mac_tx_tkeep
  ) && $stable(
      hfh_mac_tx_tlast
  ))
  else $error("beat withdrawn or changed while tready was low");

  a_tx_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    hfh_mac_tx_tvalid && mac_hfh_tx_tready && !hfh_mac_tx_tlast |=> hfh_mac_tx_tvalid)
  else $error("tvalid dropped inside a frame");

  a_tx_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    hfh_mac_tx_tvalid && !hfh_mac_tx_tlast |-> &hfh_mac_tx_tkeep)
  else $error("tkeep not all ones before tlast");

  a_tx_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    hfh_mac_tx_tvalid |-> hfh_mac_tx_tkeep[0]
                          && ((hfh_mac_tx_tkeep & (hfh_mac_tx_tkeep + 1'b1)) == '0))
  else $error("tkeep not contiguous from bit 0");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pk_regs_idle |-> !hfh_mac_tx_tvalid)
  else $error("idle while a beat is offered");

  // INPUTS
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= DESC_CNT_W'(DESC_DEPTH))
  else $error("descriptor FIFO overflow");

  a_data_after_desc :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    header_step |-> desc_count != '0)
  else $error("message header built without a descriptor");

  a_no_transfer_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_ul_clear |-> !pk_dm_desc_ready && !pk_dm_data_ready)
  else $error("transfer accepted during the uplink clear");

  // FRAME LIMITS
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_count <= FIFO_CNT_W'(FRAME_FIFO_DEPTH) && frame_beats < FIFO_CNT_W'(FRAME_FIFO_DEPTH))
  else $error("frame FIFO overflow or a frame larger than the FIFO");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_count <= QUEUE_CNT_W'(FRAME_QUEUE_DEPTH))
  else $error("frame queue overflow");

  a_msg_limit :
  assert property (@(posedge clk) disable iff (!rst_n) frame_msgs <= 7'(MAX_MSGS_PER_FRAME))
  else $error("more than 64 messages in a frame");

  // A message joins a frame only while the frame then fits the MAX_DATA_FIELD of that cycle. A
  // frame under construction keeps the messages it has when the value is lowered, so its length
  // is held to the value at its latest append.
  logic [FRAME_LEN_W-1:0] append_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_limit_q <= '0;
    end else if (header_step && concat) begin
      append_limit_q <= max_data_field;
    end
  end

  a_append_fits :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    header_step && concat |-> next_end <= (LEN_W + 1)'(max_data_field))
  else $error("message appended past the maximum data field");

  a_length_limit :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    (bld_state != 2'd0) && (frame_msgs > 7'd1) |-> frame_len <= LEN_W'(append_limit_q))
  else $error("chained frame over the maximum data field of its latest append");

  // FRAME POSITIONS
  // Tags find their beat from the Ethernet header length and the beats of the frames before. A
  // frame uses the header length it was built with up to its close, and the stream beat after
  // each frame's close is the count of beats written when its last beat is written.
  localparam int unsigned HDR_BYTES = ECPRI_HDR_BYTES + MSG_HDR_BYTES;

  logic [     LEN_W-1:0] frame_eth_bytes_q;
  logic [FIFO_CNT_W-1:0] beats_written;  // since the last clear

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_eth_bytes_q <= '0;
    end else if (header_step && (bld_state == 2'd0)) begin
      frame_eth_bytes_q <= LEN_W'(prefix_bytes) - LEN_W'(HDR_BYTES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_written <= '0;
    end else if (regs_ul_clear) begin
      beats_written <= '0;
    end else if (fifo_write) begin
      beats_written <= beats_written + 1'b1;
    end
  end

  a_frame_eth_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    (bld_state != 2'd0) |-> eth_bytes == frame_eth_bytes_q)
  else
    $error(
        "frame positions taken with %0d Ethernet header bytes, the frame has %0d",
        eth_bytes,
        frame_eth_bytes_q
    );

  a_frame_base :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    fifo_write && beat_last |-> beats_written + 1'b1 == frame_base)
  else
    $error(
        "frame ends at stream beat %0d, the builder placed its end at %0d",
        beats_written + 1'b1,
        frame_base
    );

  a_realign_fill :
  assert property (@(posedge clk) disable iff (!rst_n) realign_fill <= 7'd96)
  else $error("realigner overflow");

  a_beat_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    dm_pk_data_valid && pk_dm_data_ready |-> (data_nbytes != '0) && (data_nbytes <= 6'd32))
  else $error("data beat size outside 1 to 32");

  // A descriptor handshake with nothing to hold it would be lost
  a_desc_taken_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    dm_pk_desc_valid && pk_dm_desc_ready |-> desc_count < DESC_CNT_W'(DESC_DEPTH));

  // A control-word header counts once on the port's counter, an IQ message when it is judged
  logic cw_header_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_header_q <= 1'b0;
    end else begin
      cw_header_q <= header_step && header_cw;
    end
  end

  a_cw_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n) cw_header_q == global_sent_valid)
  else $error("control-word header without exactly one sent event");

endmodule

bind hfh_ul_packetizer hfh_ul_packetizer_assert #(
    .FRAME_FIFO_DEPTH (FRAME_FIFO_DEPTH),
    .FRAME_QUEUE_DEPTH(FRAME_QUEUE_DEPTH),
    .DESC_DEPTH       (DESC_DEPTH),
    .TAG_DEPTH        (TAG_DEPTH)
) u_assert (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_ul_clear    (regs_ul_clear),
    .max_data_field   (regs_eth_cfg.max_data_field),
    .dm_pk_desc_valid (dm_pk_desc_valid),
    .pk_dm_desc_ready (pk_dm_desc_ready),
    .dm_pk_data_valid (dm_pk_data_valid),
    .pk_dm_data_ready (pk_dm_data_ready),
    .data_nbytes      (dm_pk_data.nbytes),
    .hfh_mac_tx_tvalid(hfh_mac_tx_tvalid),
    .mac_hfh_tx_tready(mac_hfh_tx_tready),
    .hfh_mac_tx_tdata (hfh_mac_tx_tdata),
    .hfh_mac_tx_tkeep (hfh_mac_tx_tkeep),
    .hfh_mac_tx_tlast (hfh_mac_tx_tlast),
    .pk_regs_idle     (pk_regs_idle),
    .desc_count       (desc_count),
    .header_step      (header_step),
    .fifo_count       (fifo_count),
    .frame_beats      (frame_beats),
    .queue_count      (queue_count),
    .frame_msgs       (frame_msgs),
    .frame_len        (frame_len),
    .next_end         (next_end),
    .concat           (concat),
    .bld_state        (bld_state),
    .prefix_bytes     (prefix_bytes),
    .eth_bytes        (eth_bytes),
    .fifo_write       (fifo_write),
    .beat_last        (beat_last),
    .frame_base       (frame_base),
    .realign_fill     (u_realign.fill),
    .global_sent_valid(pk_regs_global_evt.valid),
    .tag_count        (tag_count),
    .tag_stored       (tag_stored),
    .tag_buf_count    (tag_buf_count),
    .tag_read_q       (tag_read_q),
    .tag_pop          (tag_pop),
    .tag_beat         (tag_buf_q[0].beat),
    .tag_deadline     (tag_buf_q[0].deadline),
    .tag_tick         (tick_now_q - UL_TICK_W'(tag_back)),
    .header_cw        (desc_head.cw),
    .sch_pk_tick      (sch_pk_tick),
    .flow_sent_evt    (pk_regs_evt),
    .deadline_evt     (pk_regs_deadline_evt),
    .regs_pk_evt_ready(regs_pk_evt_ready)
);
