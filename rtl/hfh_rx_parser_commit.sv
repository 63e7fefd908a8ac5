// Commit list, sequence window state and event counting of the downlink receive parser.
module hfh_rx_parser_commit
  import hfh_pkg::*;
  import hfh_rx_parser_pkg::*;
#(
    parameter int unsigned EVT_RESERVE = 5  // free entries an event queue has while ready
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             regs_dl_clear,
    input hfh_dl_flow_ctl_t [NUM_FLOWS-1:0] regs_dl_flow_ctl,

    output logic                          rp_regs_commit_fmt_req,
    output logic             [FLOW_W-1:0] rp_regs_commit_fmt_flow,
    // verilator lint_off UNUSEDSIGNAL
    // Only SEQ_WINDOW is read here
    input  hfh_dl_flow_fmt_t              regs_rp_commit_fmt,
    // verilator lint_on UNUSEDSIGNAL

    input  logic              wr_cm_list_valid,
    input  hfh_rp_tag_t       wr_cm_list_index,
    input  hfh_rp_entry_t     wr_cm_list_entry,
    input  logic              wr_cm_tag_valid,
    input  hfh_rp_tag_t       wr_cm_tag_index,
    output logic              cm_wr_tag_full,
    input  logic              wr_cm_end_valid,
    output logic              cm_wr_end_ready,
    input  hfh_rp_frame_end_t wr_cm_end,

    input logic pb_rp_wr_done,
    input logic pb_rp_wr_nopage,

    output logic cm_ck_frame_done,

    output logic               rp_pb_commit_valid,
    input  logic               pb_rp_commit_ready,
    output hfh_commit_t        rp_pb_commit,
    input  logic               pb_rp_commit_rsp_valid,
    input  hfh_commit_result_e pb_rp_commit_rsp_result,

    input  logic            [1:0] regs_rp_evt_ready,
    output hfh_flow_evt_t   [1:0] rp_regs_flow_evt,
    output hfh_global_evt_t [1:0] rp_regs_global_evt
);

  localparam int unsigned TAG_DEPTH = 16;
  localparam int unsigned TAG_PTR_W = 4;
  localparam int unsigned FLIGHT_DEPTH = 8;
  localparam int unsigned FLIGHT_PTR_W = 3;
  localparam int unsigned LIST_DEPTH = 2 * MAX_MSGS_PER_FRAME;
  localparam int unsigned ENTRY_W = $bits(hfh_rp_entry_t);
  localparam logic [1:0] RESTART_RUN = 2'd3;  // the fourth window failure restarts

  typedef enum logic [1:0] {
    CM_IDLE,
    CM_LIST,
    CM_DRAIN
  } cm_state_e;

  // WRITE COMPLETION
  // Row writes complete in the order they were issued, so each done pulse belongs
  // to the oldest outstanding tag.
  hfh_rp_tag_t tag_mem[TAG_DEPTH];
  logic [TAG_PTR_W-1:0] tag_wr;
  logic [TAG_PTR_W-1:0] tag_rd;
  logic [TAG_PTR_W:0] tag_count;
  logic tag_pop;
  logic [1:0][MAX_MSGS_PER_FRAME-1:0] no_page;
  logic frame;  // parity of the frame to commit next
  logic frame_written;  // none of its writes outstanding

  assign cm_wr_tag_full = (tag_count == (TAG_PTR_W + 1)'(TAG_DEPTH));
  assign tag_pop = pb_rp_wr_done && (tag_count != '0);
  assign frame_written = (tag_count == '0) || (tag_mem[tag_rd].frame != frame);

  // LIST
  cm_state_e                       state;
  logic            [MSG_CNT_W-1:0] frame_keep;
  logic            [MSG_CNT_W-1:0] read_index;
  logic                            read_req;
  logic                            list_read;
  logic            [MSG_IDX_W-1:0] list_read_index;
  logic            [  ENTRY_W-1:0] read_data;
  hfh_rp_entry_t                   list_entry;
  logic                            fetch_valid;  // list entry read, not yet decided
  logic            [MSG_IDX_W-1:0] fetch_index;
  logic                            fetch_move;
  logic                            start_read;
  hfh_rp_entry_t                   entry;
  logic                            p1_valid;
  logic            [MSG_IDX_W-1:0] p1_index;
  logic                            p1_fire;
  logic                            p1_commit;
  logic                            p1_restart;
  logic            [          1:0] p1_run;
  logic                            p1_run_write;
  hfh_flow_evt_t                   p1_flow_evt;
  hfh_global_evt_t                 p1_global_evt;
  logic            [          1:0] run_count                                        [NUM_FLOWS];
  logic                            frame_drop;

  hfh_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(LIST_DEPTH)
  ) u_list (
      .clk    (clk),
      .rd_req (list_read),
      .rd_addr({frame, list_read_index}),
      .rd_data(read_data),
      .wr_req (wr_cm_list_valid),
      .wr_addr(wr_cm_list_index),
      .wr_data(wr_cm_list_entry)
  );

  // ENDS OF FRAME
  // Queued so that the writer can go on with the next frame while the rows of this
  // one complete. At most two frames are in flight.
  hfh_rp_frame_end_t       end_mem     [2];
  logic                    end_wr;
  logic                    end_rd;
  logic              [1:0] end_count;
  hfh_rp_frame_end_t       end_head;
  logic                    frame_start;

  assign cm_wr_end_ready = (end_count != 2'd2);
  assign end_head = end_mem[end_rd];
  assign frame_start = (state == CM_IDLE) && (end_count != '0) && frame_written;
  assign list_entry = read_data;
  assign frame_drop = |end_head.flags;

  // IN-FLIGHT COMMITS
  logic [      FLOW_W-1:0] flight_flow                                      [FLIGHT_DEPTH];
  logic [       SEQ_W-1:0] flight_seq                                       [FLIGHT_DEPTH];
  logic [FLIGHT_DEPTH-1:0] flight_restart;
  logic [FLIGHT_PTR_W-1:0] flight_wr;
  logic [FLIGHT_PTR_W-1:0] flight_rd;
  logic [  FLIGHT_PTR_W:0] flight_count;
  logic                    flight_space;
  logic                    rsp;
  logic                    commit_held;  // commit offered and not yet taken
  logic                    commit_allowed;
  logic [  FLIGHT_PTR_W:0] events_open;

  assign flight_space = (flight_count < (FLIGHT_PTR_W + 1)'(FLIGHT_DEPTH));
  assign rsp = pb_rp_commit_rsp_valid && (flight_count != '0);

  // EVENT QUEUE ROOM
  // A commit is offered only while the queue of its result event has room for it
  // and for every result still in flight, because a response cannot be held back.
  // Once offered it stays valid, which is safe because no other commit is issued
  // in the meantime.
  assign events_open = flight_count + (FLIGHT_PTR_W + 1)'(rp_regs_flow_evt[1].valid);
  assign commit_allowed = flight_space && (commit_held || (regs_rp_evt_ready[1] &&
                          (events_open < (FLIGHT_PTR_W + 1)'(EVT_RESERVE))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_held <= 1'b0;
    end else if (regs_dl_clear) begin
      commit_held <= 1'b0;
    end else begin
      commit_held <= rp_pb_commit_valid && !pb_rp_commit_ready;
    end
  end

  // SEQUENCE WINDOW AT FRAME START
  // Every message of a frame is judged against the window as it was when the frame
  // began to commit, and the run of window failures moves only on a window-only
  // failure or a commit. The first update of a flow in a frame keeps the old number
  // in the flow's start field, so the number at frame start is the start field of a
  // flow touched in this frame and the last number of any other.
  typedef struct packed {
    logic [SEQ_W-1:0] last;
    logic [SEQ_W-1:0] start;
  } seq_state_t;

  logic        [NUM_FLOWS-1:0] start_known;
  logic        [NUM_FLOWS-1:0] touched;  // sequence number updated in this frame
  logic        [   FLOW_W-1:0] decide_flow_next;
  seq_state_t                  decide_read;
  logic                        decide_hit;  // last cycle's update was to the flow read
  seq_state_t                  decide_state;
  seq_state_t                  seq_written;  // update of the cycle before
  logic        [    SEQ_W-1:0] start_last;
  logic        [    SEQ_W-1:0] window;
  logic signed [    SEQ_W+1:0] window_ext;
  logic signed [    SEQ_W+1:0] seq_diff_ext;
  logic        [    SEQ_W-1:0] seq_diff;
  logic                        window_fail;
  logic                        window_only;
  logic                        entry_no_page;

  assign decide_flow_next = fetch_move ? list_entry.flow : entry.flow;
  assign decide_state = decide_hit ? seq_written : decide_read;
  assign start_last = touched[entry.flow] ? decide_state.start : decide_state.last;

  // The window of the flow decided next is read in every cycle, like the numbers
  assign rp_regs_commit_fmt_req = 1'b1;
  assign rp_regs_commit_fmt_flow = decide_flow_next;
  assign window = regs_rp_commit_fmt.seq_window;
  assign window_ext = signed'((SEQ_W + 2)'(window));
  assign seq_diff = entry.seq - start_last;
  assign seq_diff_ext = signed'((SEQ_W + 2)'(signed'(seq_diff)));
  assign window_fail  = start_known[entry.flow] && (window != '0)
                        && !((seq_diff_ext + window_ext > 0) && (seq_diff_ext <= window_ext));
  assign window_only = (entry.status == RP_OK);
  assign entry_no_page = no_page[frame][p1_index];

  // ENTRY OUTCOME
  always_comb begin
    p1_commit        = 1'b0;
    p1_restart       = 1'b0;
    p1_run_write     = 1'b0;
    p1_run           = 2'd0;
    p1_flow_evt      = '0;
    p1_global_evt    = '0;
    p1_flow_evt.flow = entry.flow;
    if (entry.status == RP_REVISION) begin
      p1_global_evt = '{valid: 1'b1, id: GCNT_RX_REVISION};
    end else if (entry.status == RP_UNKNOWN) begin
      p1_global_evt = '{valid: 1'b1, id: GCNT_RX_UNKNOWN};
    end else if (entry.status == RP_FORMAT) begin
      p1_flow_evt.valid = 1'b1;
      p1_flow_evt.id    = CNT_DL_FORMAT;
    end else if (entry.status == RP_TUNNEL) begin
      // Counted by the tunnel
    end else if (window_fail) begin
      if (window_only && !entry_no_page && (run_count[entry.flow] == RESTART_RUN)) begin
        p1_commit    = 1'b1;
        p1_restart   = 1'b1;
        p1_run_write = 1'b1;
      end else begin
        p1_flow_evt.valid = 1'b1;
        p1_flow_evt.id    = CNT_DL_SEQUENCE;
        p1_run_write      = window_only && !entry_no_page;
        p1_run            = run_count[entry.flow] + 2'd1;
      end
    end else if (entry.status == RP_LATE) begin
      p1_flow_evt.valid = 1'b1;
      p1_flow_evt.id    = CNT_DL_LATE;
    end else if (entry.status == RP_EARLY) begin
      p1_flow_evt.valid = 1'b1;
      p1_flow_evt.id    = CNT_DL_EARLY;
    end else if (entry.status == RP_DUPLICATE) begin
      p1_flow_evt.valid = 1'b1;
      p1_flow_evt.id    = CNT_DL_DUPLICATE;
    end else if (entry_no_page) begin
      p1_global_evt = '{valid: 1'b1, id: GCNT_POOL_EXHAUSTED};
    end else begin
      p1_commit    = 1'b1;
      p1_run_write = 1'b1;
    end
  end

  assign p1_fire = p1_valid && (!p1_flow_evt.valid || regs_rp_evt_ready[0]) &&
                   (!p1_commit || (pb_rp_commit_ready && commit_allowed));
  assign fetch_move = fetch_valid && (!p1_valid || p1_fire);
  // The first entry is read as the frame starts, so that the extra stage in front of
  // the decision costs no cycle per frame.
  assign start_read = frame_start && !frame_drop && (end_head.keep != '0);
  assign read_req = start_read || ((state == CM_LIST) && (read_index < frame_keep)
                                   && (!fetch_valid || fetch_move));

  // The fetched entry is read again in every cycle that it waits, because the
  // list macro holds its read data for one cycle only.
  assign list_read = read_req || fetch_valid;
  assign list_read_index = read_req ? read_index[MSG_IDX_W-1:0] : fetch_index;

  assign rp_pb_commit_valid = p1_valid && p1_commit && commit_allowed;
  assign rp_pb_commit.flow = entry.flow;
  assign rp_pb_commit.port = entry.port;
  assign rp_pb_commit.slot = entry.slot;
  assign rp_pb_commit.rfn = entry.rfn;
  assign rp_pb_commit.z = entry.z;
  assign rp_pb_commit.x = entry.x;

  // FRAME SEQUENCE
  hfh_global_evt_t frame_evt;
  hfh_global_evt_t excess_evt;

  always_comb begin
    frame_evt  = '0;
    excess_evt = '0;
    if (end_head.flags.runt) begin
      frame_evt = '{valid: 1'b1, id: GCNT_RX_RUNT};
    end else if (end_head.flags.filtered) begin
      frame_evt = '{valid: 1'b1, id: GCNT_RX_FILTERED};
    end else if (end_head.flags.oversize) begin
      frame_evt = '{valid: 1'b1, id: GCNT_RX_OVERSIZE};
    end else if (end_head.flags.bad) begin
      frame_evt = '{valid: 1'b1, id: GCNT_RX_BAD_FRAME};
    end else begin
      frame_evt  = '{valid: end_head.overrun, id: GCNT_RX_CHAIN_OVERRUN};
      excess_evt = '{valid: end_head.excess, id: GCNT_RX_EXCESS_MSG};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= CM_IDLE;
      frame              <= 1'b0;
      frame_keep         <= '0;
      read_index         <= '0;
      fetch_valid        <= 1'b0;
      fetch_index        <= '0;
      p1_valid           <= 1'b0;
      p1_index           <= '0;
      cm_ck_frame_done   <= 1'b0;
      rp_regs_flow_evt   <= '0;
      rp_regs_global_evt <= '0;
    end else if (regs_dl_clear) begin
      state              <= CM_IDLE;
      frame              <= 1'b0;
      frame_keep         <= '0;
      read_index         <= '0;
      fetch_valid        <= 1'b0;
      fetch_index        <= '0;
      p1_valid           <= 1'b0;
      p1_index           <= '0;
      cm_ck_frame_done   <= 1'b0;
      rp_regs_flow_evt   <= '0;
      rp_regs_global_evt <= '0;
    end else begin
      cm_ck_frame_done   <= 1'b0;
      rp_regs_flow_evt   <= '0;
      rp_regs_global_evt <= '0;

      case (state)
        CM_IDLE: begin
          read_index <= '0;
          if (start_read) begin
            read_index  <= MSG_CNT_W'(1);
            fetch_index <= '0;
            fetch_valid <= 1'b1;
          end
          if (frame_start) begin
            frame_keep            <= end_head.keep;
            rp_regs_global_evt[1] <= frame_evt;
            rp_regs_global_evt[0] <= excess_evt;
            state                 <= (frame_drop || (end_head.keep == '0)) ? CM_DRAIN : CM_LIST;
          end
        end
        CM_LIST: begin
          if (read_req) begin
            read_index  <= read_index + 1'b1;
            fetch_index <= read_index[MSG_IDX_W-1:0];
            fetch_valid <= 1'b1;
          end else if (fetch_move) begin
            fetch_valid <= 1'b0;
          end
          if (fetch_move) begin
            p1_index <= fetch_index;
            p1_valid <= 1'b1;
          end else if (p1_fire) begin
            p1_valid <= 1'b0;
          end
          if (p1_fire) begin
            rp_regs_flow_evt[0]   <= p1_flow_evt;
            rp_regs_global_evt[0] <= p1_global_evt;
          end
          if (!read_req && (read_index == frame_keep) && !fetch_valid && (!p1_valid || p1_fire)) begin
            state <= CM_DRAIN;
          end
        end
        CM_DRAIN: begin
          if ((flight_count == '0) && !rsp) begin
            state            <= CM_IDLE;
            read_index       <= '0;
            frame            <= !frame;
            cm_ck_frame_done <= 1'b1;
          end
        end
        default: begin
          state <= CM_IDLE;
        end
      endcase

      if (rsp) begin
        rp_regs_flow_evt[1].flow <= flight_flow[flight_rd];
        case (pb_rp_commit_rsp_result)
          COMMIT_ACCEPTED: begin
            rp_regs_flow_evt[1].valid <= 1'b1;
            rp_regs_flow_evt[1].id    <= CNT_DL_ACCEPTED;
          end
          COMMIT_LATE: begin
            rp_regs_flow_evt[1].valid <= 1'b1;
            rp_regs_flow_evt[1].id    <= CNT_DL_LATE;
          end
          COMMIT_DUPLICATE: begin
            rp_regs_flow_evt[1].valid <= 1'b1;
            rp_regs_flow_evt[1].id    <= CNT_DL_DUPLICATE;
          end
          COMMIT_FLUSHED: begin
          end
          default: begin
          end
        endcase
      end
    end
  end

  // TAGS AND IN-FLIGHT QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr         <= '0;
      tag_rd         <= '0;
      tag_count      <= '0;
      end_wr         <= 1'b0;
      end_rd         <= 1'b0;
      end_count      <= '0;
      no_page        <= '0;
      flight_wr      <= '0;
      flight_rd      <= '0;
      flight_count   <= '0;
      flight_restart <= '0;
    end else if (regs_dl_clear) begin
      tag_wr         <= '0;
      tag_rd         <= '0;
      tag_count      <= '0;
      end_wr         <= 1'b0;
      end_rd         <= 1'b0;
      end_count      <= '0;
      no_page        <= '0;
      flight_wr      <= '0;
      flight_rd      <= '0;
      flight_count   <= '0;
      flight_restart <= '0;
    end else begin
      if (wr_cm_tag_valid) begin
        tag_wr <= tag_wr + 1'b1;
      end
      if (tag_pop) begin
        tag_rd <= tag_rd + 1'b1;
      end
      tag_count <= tag_count + (TAG_PTR_W + 1)'(wr_cm_tag_valid) - (TAG_PTR_W + 1)'(tag_pop);
      if (wr_cm_end_valid && cm_wr_end_ready) begin
        end_wr <= !end_wr;
      end
      if (frame_start) begin
        end_rd <= !end_rd;
      end
      end_count <= end_count + 2'(wr_cm_end_valid && cm_wr_end_ready) - 2'(frame_start);
      if (cm_ck_frame_done) begin
        no_page[!frame] <= '0;
      end
      if (tag_pop && pb_rp_wr_nopage) begin
        no_page[tag_mem[tag_rd].frame][tag_mem[tag_rd].index] <= 1'b1;
      end

      if (rp_pb_commit_valid && pb_rp_commit_ready) begin
        flight_wr                 <= flight_wr + 1'b1;
        flight_restart[flight_wr] <= p1_restart;
      end
      if (rsp) begin
        flight_rd <= flight_rd + 1'b1;
      end
      flight_count <= flight_count
                      + (FLIGHT_PTR_W + 1)'(rp_pb_commit_valid && pb_rp_commit_ready)
                      - (FLIGHT_PTR_W + 1)'(rsp);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_cm_tag_valid) begin
      tag_mem[tag_wr] <= wr_cm_tag_index;
    end
    if (wr_cm_end_valid && cm_wr_end_ready) begin
      end_mem[end_wr] <= wr_cm_end;
    end
    if (rp_pb_commit_valid && pb_rp_commit_ready) begin
      flight_flow[flight_wr] <= entry.flow;
      flight_seq[flight_wr]  <= entry.seq;
    end
  end

  // SEQUENCE WINDOW STATE
  // Two copies of the per-flow numbers take the same writes. The decision stage reads
  // one for the entry it holds or takes next, and the response path reads the other
  // for the flow whose response can arrive next. Both are read every cycle, and the
  // update of the cycle before is bypassed because a read of the written address in
  // the same cycle is undefined in the macro.
  logic       [NUM_FLOWS-1:0] seq_known;
  logic       [   FLOW_W-1:0] rsp_flow;
  logic       [   FLOW_W-1:0] rsp_flow_next;
  logic       [    SEQ_W-1:0] rsp_seq;
  logic       [    SEQ_W-1:0] rsp_diff;
  logic                       rsp_update;
  seq_state_t                 rsp_read;
  logic                       rsp_hit;
  seq_state_t                 rsp_state;
  seq_state_t                 seq_update;

  assign rsp_flow = flight_flow[flight_rd];
  assign rsp_flow_next = ((flight_count - (FLIGHT_PTR_W + 1)'(rsp)) == '0) ? entry.flow
                         : flight_flow[flight_rd + FLIGHT_PTR_W'(rsp)];
  assign rsp_seq = flight_seq[flight_rd];
  assign rsp_state = rsp_hit ? seq_written : rsp_read;
  assign rsp_diff = rsp_seq - rsp_state.last;
  assign rsp_update = rsp && (pb_rp_commit_rsp_result == COMMIT_ACCEPTED)
                      && (flight_restart[flight_rd] || !seq_known[rsp_flow]
                          || (!rsp_diff[SEQ_W-1] && (rsp_diff != '0)));
  assign seq_update = '{
          last: rsp_seq,
          start: touched[rsp_flow] ? rsp_state.start : rsp_state.last
      };

  hfh_ram_1r1w #(
      .WIDTH($bits(seq_state_t)),
      .DEPTH(NUM_FLOWS),
      .MACRO(1'b1)
  ) u_seq_decide (
      .clk    (clk),
      .rd_req (1'b1),
      .rd_addr(decide_flow_next),
      .rd_data(decide_read),
      .wr_req (rsp_update),
      .wr_addr(rsp_flow),
      .wr_data(seq_update)
  );

  hfh_ram_1r1w #(
      .WIDTH($bits(seq_state_t)),
      .DEPTH(NUM_FLOWS),
      .MACRO(1'b1)
  ) u_seq_response (
      .clk    (clk),
      .rd_req (1'b1),
      .rd_addr(rsp_flow_next),
      .rd_data(rsp_read),
      .wr_req (rsp_update),
      .wr_addr(rsp_flow),
      .wr_data(seq_update)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_hit <= 1'b0;
      rsp_hit    <= 1'b0;
      touched    <= '0;
    end else begin
      decide_hit <= rsp_update && (rsp_flow == decide_flow_next);
      rsp_hit    <= rsp_update && (rsp_flow == rsp_flow_next);
      if (regs_dl_clear || frame_start) begin
        touched <= '0;
      end else if (rsp_update) begin
        touched[rsp_flow] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_update) begin
      seq_written <= seq_update;
    end
    if (fetch_move) begin
      entry <= list_entry;
    end
  end

  // Flags and window failure runs stay in flops, as they are cleared for every
  // disabled flow at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_known   <= '0;
      start_known <= '0;
      for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
        run_count[f] <= '0;
      end
    end else begin
      for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
        if (regs_dl_clear || !regs_dl_flow_ctl[f].enable) begin
          seq_known[f]   <= 1'b0;
          start_known[f] <= 1'b0;
          run_count[f]   <= '0;
        end else begin
          if (frame_start) begin
            start_known[f] <= seq_known[f];
          end
          if (rsp_update && (rsp_flow == FLOW_W'(f))) begin
            seq_known[f] <= 1'b1;
          end
          if (p1_fire && p1_run_write && (entry.flow == FLOW_W'(f))) begin
            run_count[f] <= p1_run;
          end
        end
      end
    end
  end

endmodule
