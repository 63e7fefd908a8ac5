// Walks the concatenated messages of a data field at one header per cycle.
module hfh_rx_parser_walker
  import hfh_pkg::*;
  import hfh_rx_parser_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic regs_dl_clear,

    input  logic                fc_wk_valid,
    output logic                wk_fc_ready,
    input  hfh_rp_beat_t        fc_wk_beat,
    input  hfh_rp_frame_flags_t fc_wk_flags,

    output logic              wk_wr_beat_valid,
    input  logic              wr_wk_beat_ready,
    output logic [AXIS_W-1:0] wk_wr_beat_data,
    output logic              wk_wr_beat_last,

    output logic         wk_ck_valid,
    input  logic         ck_wk_ready,
    output hfh_rp_desc_t wk_ck_desc
);

  // WINDOW OF TWO BEATS
  // The walk holds the current beat here and reads the next one in the output
  // register of the frame checks without taking it, so that no second copy is kept.
  hfh_rp_beat_t        current;
  hfh_rp_frame_flags_t current_flags;
  logic                cur_valid;
  logic                advance;
  logic                fill;

  assign wk_fc_ready = !cur_valid || advance;
  assign fill = fc_wk_valid && wk_fc_ready;

  // CHAIN STATE
  logic [BEAT_IDX_W-1:0] beat_index;  // of the current beat
  logic header_pending;
  logic [OFFSET_W-1:0] header_offset;
  logic [OFFSET_W-1:0] message_end;
  logic [MSG_CNT_W-1:0] message_count;
  logic last_listed;  // last walked message is in the commit list
  logic [OFFSET_W-1:0] listed_end;  // end of the data of the last listed message
  logic chain_closed;  // no listed message can follow in this frame
  logic unneeded;  // current beat holds no data of a listed message
  logic excess;

  // HEADER EXTRACTION
  logic cur_last;
  logic [OFFSET_W-1:0] data_length;
  logic [OFFSET_W-1:0] header_end;
  logic [2*AXIS_W-1:0] pair;
  // verilator lint_off UNUSEDSIGNAL
  // The reserved bits of the common header are ignored on receive
  logic [MSG_ALL_HDR_BYTES*8-1:0] header_bytes;
  // verilator lint_on UNUSEDSIGNAL
  hfh_rp_header_t header;
  logic header_here;
  logic header_cut;
  logic header_ready;
  logic parse;
  logic listed;
  logic [OFFSET_W-1:0] next_end;
  logic [OFFSET_W-1:0] next_header;
  logic next_here;
  logic [OFFSET_W-1:0] next_length;
  logic header_over;
  logic end_frame;
  logic message_over;
  logic past_limit;

  assign cur_last     = current.last;
  assign data_length  = {beat_index, 5'd0} + OFFSET_W'(current.nbytes);
  assign header_end   = header_offset + OFFSET_W'(MSG_ALL_HDR_BYTES);
  assign pair         = {fc_wk_beat.data, current.data};
  assign header_bytes = (MSG_ALL_HDR_BYTES * 8)'(pair >> {header_offset[4:0], 3'd0});

  always_comb begin
    header.revision     = header_bytes[7:4];
    header.concat       = header_bytes[0];
    header.msg_type     = header_bytes[15:8];
    header.payload_size = {header_bytes[23:16], header_bytes[31:24]};
    header.flow_byte    = header_bytes[39:32];
    header.seq          = {header_bytes[47:40], header_bytes[55:48]};
    header.rfn          = header_bytes[63:56];
    header.z            = header_bytes[71:64];
    header.x            = header_bytes[79:72];
    header.format       = header_bytes[87:80];
    header.n_byte       = header_bytes[95:88];
  end

  // A header that starts in the current beat blocks its advance until it is parsed,
  // unless the frame ends first, which is a chain overrun.
  assign header_here = cur_valid && header_pending && (header_offset[OFFSET_W-1:5] == beat_index);
  assign header_cut = cur_last && (header_end > data_length);
  assign header_ready = header_here && !header_cut
                        && ((header_offset[4:0] <= 5'(AXIS_BYTES - MSG_ALL_HDR_BYTES))
                            || fc_wk_valid);
  assign listed = (message_count < MSG_CNT_W'(MAX_MSGS_PER_FRAME));
  assign parse = header_ready && (!listed || ck_wk_ready);

  assign next_end = header_offset + OFFSET_W'(ECPRI_HDR_BYTES) + OFFSET_W'(header.payload_size);
  assign next_header = {next_end[OFFSET_W-1:2] + (OFFSET_W - 2)'(next_end[1:0] != 2'd0), 2'd0};
  assign next_here = header.concat && (next_header[OFFSET_W-1:5] == beat_index);

  // A header can be parsed while the frame ends inside its second beat. Below a
  // payload size of 8 its message then ends before its header does, so the message
  // end is taken from the header and the walk stops there.
  assign next_length = {beat_index + 1'b1, 5'd0} + OFFSET_W'(fc_wk_beat.nbytes);
  assign header_over = !cur_last && fc_wk_beat.last && (header_end > next_length);

  // The current beat moves on when no header is left in it. A last beat waits for a
  // cycle without a parse so that the end of frame has the descriptor port alone.
  assign end_frame = cur_last && !(header_here && !header_cut) && !parse;
  assign advance   = cur_valid && (wr_wk_beat_ready || unneeded)
                     && (parse ? (!cur_last && !next_here)
                               : (!(header_here && !header_cut)
                                  && (!cur_last || ck_wk_ready)));

  // Once no listed message can follow, the beats past the last listed data are
  // not passed on, because the writer holds every beat until the end of frame
  // and padding or excess messages can be longer than its queue. The last beat
  // always goes, as it ends the frame in the writer.
  assign chain_closed = !header_pending || (message_count == MSG_CNT_W'(MAX_MSGS_PER_FRAME));
  assign unneeded = chain_closed && !cur_last && ({beat_index, 5'd0} >= listed_end);

  assign message_over = (message_end > data_length);

  // A message past the 64th counts as excess only once the chain has gone beyond
  // it, because an overrun of that message takes precedence.
  assign past_limit = (message_count == MSG_CNT_W'(MAX_MSGS_PER_FRAME)) && !last_listed;

  // OUTPUTS
  assign wk_wr_beat_valid = advance && !unneeded;
  assign wk_wr_beat_data = current.data;
  assign wk_wr_beat_last = current.last;

  always_comb begin
    wk_ck_valid = 1'b0;
    wk_ck_desc  = '0;
    if (header_ready && listed) begin
      wk_ck_valid            = 1'b1;
      wk_ck_desc.header      = header;
      wk_ck_desc.data_offset = header_end;
      wk_ck_desc.index       = message_count[MSG_IDX_W-1:0];
    end else if (end_frame && cur_valid && wr_wk_beat_ready) begin
      wk_ck_valid                  = 1'b1;
      wk_ck_desc.end_marker        = 1'b1;
      wk_ck_desc.frame_end.flags   = current_flags;
      wk_ck_desc.frame_end.overrun = header_pending || message_over;
      wk_ck_desc.frame_end.excess  = excess || (past_limit && !message_over);
      wk_ck_desc.frame_end.keep    = message_count - MSG_CNT_W'(message_over && last_listed);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid      <= 1'b0;
      beat_index     <= '0;
      header_pending <= 1'b1;
      header_offset  <= '0;
      message_end    <= '0;
      listed_end     <= '0;
      message_count  <= '0;
      last_listed    <= 1'b0;
      excess         <= 1'b0;
    end else if (regs_dl_clear) begin
      cur_valid      <= 1'b0;
      beat_index     <= '0;
      header_pending <= 1'b1;
      header_offset  <= '0;
      message_end    <= '0;
      listed_end     <= '0;
      message_count  <= '0;
      last_listed    <= 1'b0;
      excess         <= 1'b0;
    end else begin
      cur_valid <= fill || (cur_valid && !advance);

      if (parse) begin
        header_pending <= header.concat && !header_over;
        header_offset  <= next_header;
        message_end    <= header_over ? header_end : next_end;
        last_listed    <= listed;
        if (listed) begin
          message_count <= message_count + 1'b1;
          listed_end    <= next_end;
        end
        if (past_limit) begin
          excess <= 1'b1;
        end
      end

      if (advance && cur_last) begin
        beat_index     <= '0;
        header_pending <= 1'b1;
        header_offset  <= '0;
        message_end    <= '0;
        listed_end     <= '0;
        message_count  <= '0;
        last_listed    <= 1'b0;
        excess         <= 1'b0;
      end else if (advance) begin
        beat_index <= beat_index + 1'b1;
      end
    end
  end

  // Window data only
  always_ff @(posedge clk) begin
    if (fill) begin
      current       <= fc_wk_beat;
      current_flags <= fc_wk_flags;
    end
  end

endmodule
