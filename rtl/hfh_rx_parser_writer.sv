// Writes message data into the flow rings as byte-aligned rows.
module hfh_rx_parser_writer
  import hfh_pkg::*;
  import hfh_rx_parser_pkg::*;
#(
    parameter bit CW_TUNNEL = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic regs_dl_clear,

    input  logic              wk_wr_beat_valid,
    output logic              wr_wk_beat_ready,
    input  logic [AXIS_W-1:0] wk_wr_beat_data,
    input  logic              wk_wr_beat_last,

    input  logic        ck_wr_valid,
    output logic        wr_ck_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The message number is read by the tunnel output only
    input  hfh_rp_msg_t ck_wr_msg,
    // verilator lint_on UNUSEDSIGNAL

    output logic         rp_pb_wr_valid,
    input  logic         pb_rp_wr_ready,
    output hfh_ring_wr_t rp_pb_wr,

    output logic          wr_cm_list_valid,
    output hfh_rp_tag_t   wr_cm_list_index,
    output hfh_rp_entry_t wr_cm_list_entry,

    output logic        wr_cm_tag_valid,
    output hfh_rp_tag_t wr_cm_tag_index,
    input  logic        cm_wr_tag_full,

    output logic              wr_cm_end_valid,
    input  logic              cm_wr_end_ready,
    output hfh_rp_frame_end_t wr_cm_end,

    output logic            rp_tn_cw_valid,
    input  logic            tn_rp_cw_ready,
    output hfh_cw_rx_beat_t rp_tn_cw,
    output logic            rp_tn_frame_valid,
    output logic            rp_tn_frame_good
);

  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic              last;
  } near_beat_t;

  // Deep enough to cover the check latency at the line rate with 32-byte messages,
  // which eight beats are not. The four oldest beats sit in flops, rows are cut
  // from the three oldest of them, and the rest wait in a register file.
  localparam int unsigned BEAT_DEPTH = 12;
  localparam int unsigned WINDOW_DEPTH = 4;
  localparam int unsigned RAM_DEPTH = BEAT_DEPTH - WINDOW_DEPTH;
  localparam int unsigned RAM_PTR_W = 3;
  localparam int unsigned BEAT_CNT_W = 4;
  localparam int unsigned NEAR_BEAT_W = $bits(near_beat_t);

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_ROWS,
    WR_END
  } wr_state_e;

  // BEAT QUEUE
  near_beat_t window[WINDOW_DEPTH];
  logic [1:0] window_wr;
  logic [1:0] window_rd;
  logic [2:0] window_count;
  logic [RAM_PTR_W-1:0] ram_wr;
  logic [RAM_PTR_W-1:0] ram_rd;
  logic [RAM_PTR_W:0] ram_count;
  logic ram_read;
  logic ram_pending;  // read issued, beat on the RAM output in this cycle
  logic [NEAR_BEAT_W-1:0] ram_data;
  logic [BEAT_CNT_W-1:0] beat_count;
  logic push;
  logic push_window;
  near_beat_t push_beat;
  logic [BEAT_IDX_W-1:0] front_index;  // data field beat number of the oldest beat
  near_beat_t near[3];  // the three oldest beats
  logic pop;

  assign beat_count = BEAT_CNT_W'(window_count) + BEAT_CNT_W'(ram_pending) + BEAT_CNT_W'(ram_count);
  // A full RAM takes no beat, because the write would meet the read of the same
  // entry.
  assign wr_wk_beat_ready = (beat_count < BEAT_CNT_W'(BEAT_DEPTH))
                            && (ram_count != (RAM_PTR_W + 1)'(RAM_DEPTH));
  assign push = wk_wr_beat_valid && wr_wk_beat_ready;
  assign push_beat = '{data: wk_wr_beat_data, last: wk_wr_beat_last};

  // A beat goes straight to the window while nothing older waits in the RAM. The
  // RAM is read ahead, so that a pop is refilled one cycle later and the three
  // oldest beats stay in the window.
  assign push_window = push && (ram_count == '0) && !ram_pending
                       && ((window_count != 3'(WINDOW_DEPTH)) || pop);
  assign ram_read = (ram_count != '0)
                    && ((4'(window_count) + 4'(ram_pending)) < (4'(WINDOW_DEPTH) + 4'(pop)));

  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      near[i] = window[2'(window_rd+2'(i))];
    end
  end

  hfh_ram_1r1w #(
      .WIDTH(NEAR_BEAT_W),
      .DEPTH(RAM_DEPTH),
      .MACRO(1'b1)
  ) u_beats (
      .clk    (clk),
      .rd_req (ram_read),
      .rd_addr(ram_rd),
      .rd_data(ram_data),
      .wr_req (push && !push_window),
      .wr_addr(ram_wr),
      .wr_data(push_beat)
  );

  // MESSAGE STATE
  wr_state_e state;
  logic load;
  logic [BEAT_IDX_W-1:0] consume;  // beats below this one are no longer needed
  logic [FLOW_W-1:0] msg_flow;
  hfh_rp_tag_t msg_entry;
  logic [RING_ROW_W-1:0] msg_row;
  logic [RING_ROW_W-1:0] msg_row_last;
  logic msg_first;
  logic [4:0] msg_lane_first;
  logic [4:0] msg_lane_last;
  logic [OFFSET_W:0] msg_row_base;  // data field offset of ring byte 0 of the row, plus 32
  logic [BEAT_IDX_W-1:0] msg_data_beat;
  logic [OFFSET_W-1:0] msg_data_end;
  logic [4:0] msg_delta;
  logic msg_tunnel;  // control-word message, streamed to the tunnel
  logic msg_empty;  // control-word message without data
  logic msg_split;  // its header spans two beats
  logic w1_valid;
  logic w1_tunnel;
  logic tunnel_valid;
  hfh_rp_frame_end_t frame_end;

  // ROW SELECTION
  logic last_row;
  logic [1:0] low_pick;
  logic [BEAT_IDX_W-1:0] first_beat;
  logic [BEAT_IDX_W-1:0] last_beat;
  logic [BEAT_IDX_W-1:0] low_beat_plus;
  logic [BEAT_IDX_W-1:0] rel_first;
  logic [BEAT_IDX_W-1:0] rel_last;

  logic available;
  logic abandon;
  logic row_ready;
  logic tail_row;
  logic tunnel_ready;
  logic w1_free;
  logic fire;
  logic row_end;  // last row of the message goes, or the message is cut
  logic [OFFSET_W:0] row_base_next;

  assign last_row = (msg_row == msg_row_last) || msg_empty;
  assign row_base_next = msg_row_base + (OFFSET_W + 1)'(AXIS_BYTES);
  assign low_beat_plus = BEAT_IDX_W'(msg_row_base >> 5);

  // Beats holding the first and last data field bytes of the row
  assign first_beat = msg_first ? msg_data_beat : (low_beat_plus - 1'b1);
  assign last_beat  = last_row ? BEAT_IDX_W'((msg_data_end - 1'b1) >> 5)
                               : BEAT_IDX_W'((msg_row_base - 1'b1) >> 5);
  assign rel_first = first_beat - front_index;
  assign rel_last = last_beat - front_index;
  assign low_pick = 2'(low_beat_plus - front_index);
  assign available = ((BEAT_IDX_W + 1)'(window_count) > (BEAT_IDX_W + 1)'(rel_last));

  // A message whose bytes run past the last beat of the frame is cut here, and
  // the end of frame drops it as a chain overrun.
  assign abandon = ((window_count >= 3'd1) && near[0].last && (rel_last > 0))
                   || ((window_count >= 3'd2) && near[1].last && (rel_last > 1));
  assign row_ready = (rel_first <= 1) && available && !abandon;

  // The last row of a control-word message that reaches the last beat of the frame
  // waits for the next checked item. Only the end of frame can follow it, and that
  // tells whether the message ran past the frame end. A message without data whose
  // header spans two beats waits likewise, because the frame can end inside its
  // header.
  assign tail_row = ((window_count >= 3'd1) && near[0].last && (rel_last == 0))
                    || ((window_count >= 3'd2) && near[1].last && (rel_last == 1))
                    || ((window_count >= 3'd3) && near[2].last && (rel_last == 2));
  assign tunnel_ready = (msg_empty && (!msg_split || ck_wr_valid)) || abandon
                        || (row_ready && (!(last_row && tail_row) || ck_wr_valid));
  assign fire = (state == WR_ROWS) && w1_free
                && (msg_tunnel ? tunnel_ready : (row_ready && !cm_wr_tag_full));

  // A cut control-word message still sends a last beat that marks it dropped
  assign row_end = (state == WR_ROWS)
                   && (msg_tunnel ? (fire && (last_row || (abandon && !msg_empty)))
                                  : (abandon || (fire && last_row)));

  // BEAT RELEASE
  // The end of a frame that forwarded control words waits until its last beat has
  // left for the tunnel.
  logic frame_tunnel;  // a control-word beat of this frame was forwarded
  logic tunnel_busy;
  logic end_clear;

  assign tunnel_busy = (w1_valid && w1_tunnel) || tunnel_valid;
  assign end_clear = !(frame_tunnel && tunnel_busy);
  assign wr_cm_end_valid = (state == WR_END) && (window_count != '0) && near[0].last && end_clear;
  assign wr_cm_end = frame_end;
  assign pop = (window_count != '0)
               && ((state == WR_END) ? (!near[0].last || (cm_wr_end_ready && end_clear))
                                     : (!near[0].last && (front_index < consume)));

  // MESSAGE INTAKE
  logic load_tunnel;
  // verilator lint_off UNUSEDSIGNAL
  // Most header bytes go to the tunnel output only
  hfh_rp_cw_fields_t load_fields;
  // verilator lint_on UNUSEDSIGNAL
  logic [15:0] load_payload;
  logic [MSG_BYTE_W-1:0] load_bytes;
  logic [RING_BYTE_W-1:0] load_place;
  logic [RING_BYTE_W-1:0] ring_end;
  logic [BEAT_IDX_W-1:0] skip_beat;
  logic header_held;  // header register still needed by a control-word beat

  assign skip_beat = BEAT_IDX_W'((ck_wr_msg.data_offset + OFFSET_W'(ck_wr_msg.data_bytes)) >> 5);

  // Control-word data lands at byte 0 of the first beat, as if at ring byte 0. A
  // payload too long for the byte count saturates, because it runs past any frame.
  assign load_tunnel = CW_TUNNEL && !ck_wr_msg.end_marker && (ck_wr_msg.entry.status == RP_TUNNEL);
  assign load_fields = ck_wr_msg.ring_byte[$bits(hfh_rp_cw_fields_t)-1:0];
  assign load_payload = {load_fields.payload_high, ck_wr_msg.data_bytes};
  always_comb begin
    load_bytes = ck_wr_msg.data_bytes;
    load_place = ck_wr_msg.ring_byte;
    if (load_tunnel) begin
      load_place = '0;
      if (load_payload < 16'(MSG_HDR_BYTES)) begin
        load_bytes = '0;
      end else if (load_payload[15:MSG_BYTE_W] != '0) begin
        load_bytes = '1;
      end else begin
        load_bytes = ck_wr_msg.data_bytes - MSG_BYTE_W'(MSG_HDR_BYTES);
      end
    end
  end

  // The next message is taken in the cycle the last row of the current one goes. A
  // control-word message waits until the one before it has left, as they share the
  // header register.
  assign header_held = msg_tunnel || tunnel_busy;
  // The first message of the next frame is taken in the cycle the end goes, so
  // that a frame end costs no cycle here.
  assign wr_ck_ready = ((state == WR_IDLE) || ((state == WR_ROWS) && fire && last_row)
                        || ((state == WR_END) && wr_cm_end_valid && cm_wr_end_ready))
                       && !(load_tunnel && header_held);
  assign load = ck_wr_valid && wr_ck_ready;
  assign ring_end = load_place + RING_BYTE_W'(load_bytes) - 1'b1;
  assign wr_cm_list_valid = load && !ck_wr_msg.end_marker;
  assign wr_cm_list_index = ck_wr_msg.list_index;
  assign wr_cm_list_entry = ck_wr_msg.entry;
  assign wr_cm_tag_valid = fire && !msg_tunnel;
  assign wr_cm_tag_index = msg_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_wr    <= '0;
      window_rd    <= '0;
      window_count <= '0;
      ram_wr       <= '0;
      ram_rd       <= '0;
      ram_count    <= '0;
      ram_pending  <= 1'b0;
      front_index  <= '0;
      state        <= WR_IDLE;
      consume      <= '0;
      frame_end    <= '0;
      msg_tunnel   <= 1'b0;
    end else if (regs_dl_clear) begin
      window_wr    <= '0;
      window_rd    <= '0;
      window_count <= '0;
      ram_wr       <= '0;
      ram_rd       <= '0;
      ram_count    <= '0;
      ram_pending  <= 1'b0;
      front_index  <= '0;
      state        <= WR_IDLE;
      consume      <= '0;
      frame_end    <= '0;
      msg_tunnel   <= 1'b0;
    end else begin
      if (push_window || ram_pending) begin
        window_wr <= window_wr + 1'b1;
      end
      if (pop) begin
        window_rd <= window_rd + 1'b1;
      end
      window_count <= window_count + 3'(push_window || ram_pending) - 3'(pop);
      if (push && !push_window) begin
        ram_wr <= ram_wr + 1'b1;
      end
      if (ram_read) begin
        ram_rd <= ram_rd + 1'b1;
      end
      ram_count <= ram_count + (RAM_PTR_W + 1)'(push && !push_window) - (RAM_PTR_W + 1)'(ram_read);
      ram_pending <= ram_read;
      if (pop && near[0].last) begin
        front_index <= '0;
      end else if (pop) begin
        front_index <= front_index + 1'b1;
      end

      if (load) begin
        msg_tunnel <= load_tunnel;
      end else if (row_end) begin
        msg_tunnel <= 1'b0;
      end

      if (load && ck_wr_msg.end_marker) begin
        state     <= WR_END;
        frame_end <= ck_wr_msg.frame_end;
      end else if (load && ((ck_wr_msg.write && (ck_wr_msg.data_bytes != '0)) || load_tunnel)) begin
        state   <= WR_ROWS;
        consume <= ck_wr_msg.data_offset[OFFSET_W-1:5];
      end else if (load) begin
        state   <= WR_IDLE;
        consume <= skip_beat;
      end else if (row_end) begin
        state   <= WR_IDLE;
        consume <= msg_data_end[OFFSET_W-1:5];
      end else if ((state == WR_ROWS) && fire) begin
        consume <= BEAT_IDX_W'(row_base_next >> 5) - 1'b1;
      end else if ((state == WR_END) && wr_cm_end_valid && cm_wr_end_ready) begin
        state   <= WR_IDLE;
        consume <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_pending) begin
      window[window_wr] <= near_beat_t'(ram_data);
    end else if (push_window) begin
      window[window_wr] <= push_beat;
    end
    if (load && !ck_wr_msg.end_marker) begin
      msg_flow <= ck_wr_msg.entry.flow;
      msg_entry <= ck_wr_msg.list_index;
      msg_row <= load_place[RING_BYTE_W-1:5];
      msg_row_last <= ring_end[RING_BYTE_W-1:5];
      msg_first <= 1'b1;
      msg_empty <= load_tunnel && (load_bytes == '0);
      msg_split <= (ck_wr_msg.data_offset[4:0] != '0)
                   && (ck_wr_msg.data_offset[4:0] < 5'(MSG_ALL_HDR_BYTES));
      msg_lane_first <= load_place[4:0];
      msg_lane_last <= ring_end[4:0];
      msg_row_base    <= (OFFSET_W + 1)'(ck_wr_msg.data_offset) + (OFFSET_W + 1)'(AXIS_BYTES)
                         - (OFFSET_W + 1)'(load_place[4:0]);
      msg_data_beat <= ck_wr_msg.data_offset[OFFSET_W-1:5];
      msg_data_end <= ck_wr_msg.data_offset + OFFSET_W'(load_bytes);
      msg_delta <= ck_wr_msg.data_offset[4:0] - load_place[4:0];
    end else if (fire) begin
      msg_row      <= msg_row + 1'b1;
      msg_first    <= 1'b0;
      msg_row_base <= row_base_next;
    end
  end

  // ROW ASSEMBLY, STAGE 1
  logic           [   AXIS_W-1:0] w1_mix;
  logic           [          4:0] w1_delta;
  hfh_ring_addr_t                 w1_addr;
  logic           [ROW_BYTES-1:0] w1_enable;
  logic                           w2_free;
  logic           [ROW_BYTES-1:0] enable_next;
  logic           [          4:0] lane_low;
  logic           [          4:0] lane_high;

  assign w2_free   = (!rp_pb_wr_valid || pb_rp_wr_ready) && (!tunnel_valid || tn_rp_cw_ready);
  assign w1_free   = !w1_valid || w2_free;
  assign lane_low  = msg_first ? msg_lane_first : 5'd0;
  assign lane_high = last_row ? msg_lane_last : 5'd31;

  always_comb begin
    for (int unsigned b = 0; b < ROW_BYTES; b++) begin
      enable_next[b] = (5'(b) >= lane_low) && (5'(b) <= lane_high);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid       <= 1'b0;
      w1_tunnel      <= 1'b0;
      rp_pb_wr_valid <= 1'b0;
      tunnel_valid   <= 1'b0;
      frame_tunnel   <= 1'b0;
    end else if (regs_dl_clear) begin
      w1_valid       <= 1'b0;
      w1_tunnel      <= 1'b0;
      rp_pb_wr_valid <= 1'b0;
      tunnel_valid   <= 1'b0;
      frame_tunnel   <= 1'b0;
    end else begin
      if (w1_free) begin
        w1_valid  <= fire;
        w1_tunnel <= fire && msg_tunnel;
      end
      if (w2_free) begin
        rp_pb_wr_valid <= w1_valid && !w1_tunnel;
        tunnel_valid   <= w1_valid && w1_tunnel;
      end

      if (wr_cm_end_valid && cm_wr_end_ready) begin
        frame_tunnel <= 1'b0;
      end else if (fire && msg_tunnel) begin
        frame_tunnel <= 1'b1;
      end
    end
  end

  // Row bytes at or above the delta lane come from the older beat. The two beats are
  // merged before the stage register and rotated after it.
  logic [AXIS_W-1:0] high_beat;
  logic [AXIS_W-1:0] low_beat;
  logic [AXIS_W-1:0] mix;
  logic [AXIS_W-1:0] rotated;

  always_comb begin
    high_beat = near[low_pick].data;
    low_beat  = (low_pick == 2'd0) ? near[0].data : near[low_pick-2'd1].data;
    for (int unsigned j = 0; j < ROW_BYTES; j++) begin
      mix[8*j+:8] = (5'(j) >= msg_delta) ? low_beat[8*j+:8] : high_beat[8*j+:8];
    end
    rotated = AXIS_W'({w1_mix, w1_mix} >> {w1_delta, 3'd0});
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      w1_mix            <= mix;
      w1_delta          <= msg_delta;
      w1_enable         <= enable_next;
      w1_addr.flow      <= msg_flow;
      w1_addr.page_slot <= PAGE_SLOT_W'(msg_row >> ROW_IN_PAGE_W);
      w1_addr.row       <= msg_row[ROW_IN_PAGE_W-1:0];
    end
    if (w2_free && w1_valid) begin
      rp_pb_wr.addr        <= w1_addr;
      rp_pb_wr.byte_enable <= w1_enable;
      rp_pb_wr.data        <= rotated;
    end
  end

  // TUNNEL OUTPUT
  // The data register is shared with the pool write.
  if (CW_TUNNEL) begin : g_tunnel
    logic                        w1_first;
    logic                        w1_last;
    logic                        w1_dropped;
    logic        [ NBYTES_W-1:0] w1_nbytes;
    logic                        tunnel_first;
    logic                        tunnel_last;
    logic                        tunnel_dropped;
    logic        [ NBYTES_W-1:0] tunnel_nbytes;
    hfh_cw_hdr_t                 tunnel_hdr;
    logic                        frame_valid;
    logic                        frame_good;
    logic                        tunnel_cut;
    logic                        tunnel_tail;  // waits for the next checked item
    logic                        tunnel_cut_end;  // that item ends the frame without it
    logic        [MSG_IDX_W-1:0] msg_index;

    assign tunnel_tail = msg_empty ? msg_split : (last_row && tail_row);
    assign tunnel_cut_end = tunnel_tail && ck_wr_msg.end_marker
                            && (ck_wr_msg.frame_end.keep <= MSG_CNT_W'(msg_index));
    assign tunnel_cut = msg_empty ? tunnel_cut_end : (abandon || tunnel_cut_end);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_valid <= 1'b0;
        frame_good  <= 1'b0;
      end else if (regs_dl_clear) begin
        frame_valid <= 1'b0;
        frame_good  <= 1'b0;
      end else begin
        frame_valid <= wr_cm_end_valid && cm_wr_end_ready && frame_tunnel;
        if (wr_cm_end_valid && cm_wr_end_ready) begin
          frame_good <= (frame_end.flags == '0);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (load && !ck_wr_msg.end_marker) begin
        msg_index <= ck_wr_msg.index;
      end
      if (fire) begin
        w1_first <= msg_first;
        w1_last <= last_row || tunnel_cut;
        w1_dropped <= tunnel_cut;
        w1_nbytes  <= (msg_empty || tunnel_cut) ? '0
                      : last_row ? NBYTES_W'(msg_lane_last) + 1'b1 : NBYTES_W'(ROW_BYTES);
      end
      if (w2_free && w1_valid) begin
        tunnel_first   <= w1_first;
        tunnel_last    <= w1_last;
        tunnel_dropped <= w1_dropped;
        tunnel_nbytes  <= w1_nbytes;
      end
      if (load_tunnel && load) begin
        tunnel_hdr <= '{
            flow : {load_fields.flow_high, ck_wr_msg.entry.flow},
            seq: ck_wr_msg.entry.seq,
            rfn: ck_wr_msg.entry.rfn,
            z: ck_wr_msg.entry.z,
            x: ck_wr_msg.entry.x,
            format: load_fields.format,
            n_log2: load_fields.n_byte,
            payload_size: load_payload
        };
      end
    end

    assign rp_tn_cw_valid = tunnel_valid;
    assign rp_tn_cw = '{
            first: tunnel_first,
            last: tunnel_last,
            dropped: tunnel_dropped,
            hdr: tunnel_hdr,
            data: rp_pb_wr.data,
            nbytes: tunnel_nbytes
        };
    assign rp_tn_frame_valid = frame_valid;
    assign rp_tn_frame_good = frame_good;
  end else begin : g_no_tunnel
    assign rp_tn_cw_valid = 1'b0;
    assign rp_tn_cw = '0;
    assign rp_tn_frame_valid = 1'b0;
    assign rp_tn_frame_good = 1'b0;
  end

endmodule
