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

    output logic                         cm_ck_frame_done,
    output logic                         cm_ck_clear_valid,
    output hfh_rp_tag_t                  cm_ck_clear_index,
    output logic        [  LIST_IDX_W:0] cm_ck_release,
    input  logic        [LIST_DEPTH-1:0] ck_cm_discard,
    input  logic                         ck_cm_disable_valid,
    input  logic        [    FLOW_W-1:0] ck_cm_disable_flow,
    input  logic        [  LIST_IDX_W:0] ck_cm_entry_next,
    input  logic        [ NUM_PORTS-1:0] pb_rp_port_restart,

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
  localparam int unsigned END_PTR_W = 3;
  localparam int unsigned ENTRY_W = $bits(hfh_rp_entry_t);
  localparam logic [1:0] RESTART_RUN = 2'd3;  // the fourth window failure restarts

  typedef struct packed {
    hfh_rp_frame_end_t    frame_end;
    hfh_rp_tag_t          first;      // first list entry of the frame
    logic [MSG_CNT_W-1:0] listed;     // list entries of the frame
  } end_record_t;

  // WRITE COMPLETION
  // Row writes complete in the order they were issued, so each done pulse belongs
  // to the oldest outstanding tag.
  hfh_rp_tag_t                  tag_mem   [TAG_DEPTH];
  logic        [ TAG_PTR_W-1:0] tag_wr;
  logic        [ TAG_PTR_W-1:0] tag_rd;
  logic        [   TAG_PTR_W:0] tag_count;
  logic                         tag_pop;
  logic        [LIST_DEPTH-1:0] no_page;

  assign cm_wr_tag_full = (tag_count == (TAG_PTR_W + 1)'(TAG_DEPTH));
  assign tag_pop = pb_rp_wr_done && (tag_count != '0);

  // ENDS OF FRAME
  end_record_t end_mem[FRAMES_IN_FLIGHT];
  logic [END_PTR_W-1:0] end_wr;
  logic [END_PTR_W-1:0] end_rd;
  logic [END_PTR_W:0] end_count;
  end_record_t head;
  hfh_rp_tag_t list_next;  // entry after the last one listed
  hfh_rp_tag_t frame_first;  // first entry of the frame being listed
  hfh_rp_tag_t tag_offset;
  logic head_written;
  logic end_push;

  assign cm_wr_end_ready = (end_count != (END_PTR_W + 1)'(FRAMES_IN_FLIGHT));
  assign end_push = wr_cm_end_valid && cm_wr_end_ready;
  assign head = end_mem[end_rd];

  // The oldest open write belongs to the head frame or to a later one, whose
  // entries follow the head's, so the head is written once that write lies past
  // its entries.
  assign tag_offset = tag_mem[tag_rd] - head.first;
  assign head_written = (tag_count == '0) || (MSG_CNT_W'(tag_offset) >= head.listed);

  // FRAME ITEMS
  // Each frame yields its kept entries, or one end item when it is dropped, keeps
  // nothing or counts excess messages, so every frame takes at least one decision
  // cycle and its counters go out with its last item.
  logic                            gen_go;
  logic            [MSG_CNT_W-1:0] gen_index;  // next message of the head frame
  logic                            head_skip;
  logic                            gen_entry;  // the item reads a list entry
  logic                            gen_last;  // the item ends the head frame
  hfh_global_evt_t                 frame_evt;
  hfh_global_evt_t                 excess_evt;

  assign head_skip = (head.frame_end.flags != '0) || (head.frame_end.keep == '0);
  assign gen_entry = !head_skip && (gen_index < head.frame_end.keep);
  assign gen_last = !gen_entry || (((gen_index + 1'b1) == head.frame_end.keep)
                                   && !head.frame_end.excess);

  always_comb begin
    frame_evt  = '0;
    excess_evt = '0;
    if (head.frame_end.flags.runt) begin
      frame_evt = '{valid: 1'b1, id: GCNT_RX_RUNT};
    end else if (head.frame_end.flags.filtered) begin
      frame_evt = '{valid: 1'b1, id: GCNT_RX_FILTERED};
    end else if (head.frame_end.flags.oversize) begin
      frame_evt = '{valid: 1'b1, id: GCNT_RX_OVERSIZE};
    end else if (head.frame_end.flags.bad) begin
      frame_evt = '{valid: 1'b1, id: GCNT_RX_BAD_FRAME};
    end else begin
      frame_evt  = '{valid: head.frame_end.overrun, id: GCNT_RX_CHAIN_OVERRUN};
      excess_evt = '{valid: head.frame_end.excess, id: GCNT_RX_EXCESS_MSG};
    end
  end

  // FETCH STAGE
  typedef struct packed {
    logic                 entry;
    hfh_rp_tag_t          index;
    logic                 last;
    logic [MSG_CNT_W-1:0] listed;
    hfh_global_evt_t      frame_evt;
    hfh_global_evt_t      excess_evt;
  } item_t;

  logic                        fetch_valid;
  item_t                       fetch;
  logic                        fetch_first;  // first item of its frame
  item_t                       gen_item;
  logic                        fetch_move;
  logic                        frame_advance;  // first item of a frame moves to the decision
  logic                        list_read;
  hfh_rp_tag_t                 list_read_index;
  logic          [ENTRY_W-1:0] read_data;
  hfh_rp_entry_t               list_entry;

  assign gen_go = (end_count != '0) && head_written && (!fetch_valid || fetch_move);
  assign gen_item = '{
          entry: gen_entry,
          index: LIST_IDX_W'(head.first + LIST_IDX_W'(gen_index)),
          last: gen_last,
          listed: head.listed,
          frame_evt: frame_evt,
          excess_evt: excess_evt
      };
  assign frame_advance = fetch_move && fetch_first;

  // The fetched entry is read again in every cycle that it waits, because the
  // list macro holds its read data for one cycle only.
  assign list_read = (gen_go && gen_entry) || (fetch_valid && fetch.entry);
  assign list_read_index = gen_go ? gen_item.index : fetch.index;
  assign list_entry = read_data;

  hfh_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(LIST_DEPTH)
  ) u_list (
      .clk    (clk),
      .rd_req (list_read),
      .rd_addr(list_read_index),
      .rd_data(read_data),
      .wr_req (wr_cm_list_valid),
      .wr_addr(wr_cm_list_index),
      .wr_data(wr_cm_list_entry)
  );

  // DECISION STAGE
  logic p1_valid;
  item_t p1;
  hfh_rp_entry_t entry;
  logic p1_fire;
  logic p1_commit;
  logic p1_restart;
  logic [1:0] p1_run;
  logic p1_run_write;
  hfh_flow_evt_t p1_flow_evt;
  hfh_global_evt_t p1_global_evt;
  logic judged;  // status that the window and commit apply to
  logic entry_discard;
  logic flow_wait;
  logic [1:0] run_count[NUM_FLOWS];
  logic [LIST_IDX_W:0] release_ptr;

  // IN-FLIGHT COMMITS
  logic [FLOW_W-1:0] flight_flow[FLIGHT_DEPTH];
  logic [SEQ_W-1:0] flight_seq[FLIGHT_DEPTH];
  logic [FLIGHT_DEPTH-1:0] flight_valid;
  logic [FLIGHT_DEPTH-1:0] flight_restart;
  logic [FLIGHT_DEPTH-1:0] flight_current;  // made by the frame now decided
  logic [FLIGHT_DEPTH-1:0] flight_discard;  // its flow was disabled meanwhile
  logic [FLIGHT_DEPTH-1:0] flight_same;
  logic [FLIGHT_PTR_W-1:0] flight_wr;
  logic [FLIGHT_PTR_W-1:0] flight_rd;
  logic [FLIGHT_PTR_W:0] flight_count;
  logic flight_space;
  logic rsp;
  logic rsp_discard;
  logic commit_take;
  logic commit_held;  // commit offered and not yet taken
  logic commit_allowed;
  logic [FLIGHT_PTR_W:0] events_open;

  assign flight_space = (flight_count < (FLIGHT_PTR_W + 1)'(FLIGHT_DEPTH));
  assign rsp = pb_rp_commit_rsp_valid && (flight_count != '0);
  assign rsp_discard = flight_discard[flight_rd];
  assign commit_take = rp_pb_commit_valid && pb_rp_commit_ready;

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

  // SEQUENCE WINDOW
  // Every message of a frame is judged against the window as it was when the frame's
  // first item reached the decision. The first update of a flow by a commit of this
  // frame keeps the old number in the flow's start field, so the number at frame
  // start is the start field of a flow touched in this frame and the last number of
  // any other. An entry waits while a commit of its flow is in flight, so that the
  // state and the run it reads include that commit's response.
  typedef struct packed {
    logic [SEQ_W-1:0] last;
    logic [SEQ_W-1:0] start;
  } seq_state_t;

  logic        [NUM_FLOWS-1:0] seq_known;
  logic        [NUM_FLOWS-1:0] start_known;
  logic        [NUM_FLOWS-1:0] touched;  // sequence number updated by this frame
  logic        [   FLOW_W-1:0] decide_flow_next;
  seq_state_t                  decide_read;
  logic                        decide_hit;  // last cycle's update was to the flow read
  seq_state_t                  decide_state;
  seq_state_t                  seq_written;  // update of the cycle before
  logic        [    SEQ_W-1:0] start_last;
  logic                        known_at_start;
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
  assign known_at_start = touched[entry.flow] ? start_known[entry.flow] : seq_known[entry.flow];

  // The window of the flow decided next is read in every cycle, like the numbers
  assign rp_regs_commit_fmt_req = 1'b1;
  assign rp_regs_commit_fmt_flow = decide_flow_next;
  assign window = regs_rp_commit_fmt.seq_window;
  assign window_ext = signed'((SEQ_W + 2)'(window));
  assign seq_diff = entry.seq - start_last;
  assign seq_diff_ext = signed'((SEQ_W + 2)'(signed'(seq_diff)));
  assign window_fail  = known_at_start && (window != '0)
                        && !((seq_diff_ext + window_ext > 0) && (seq_diff_ext <= window_ext));
  assign window_only = (entry.status == RP_OK) && !entry_no_page;
  assign entry_no_page = no_page[p1.index];
  assign judged = (entry.status == RP_OK) || (entry.status == RP_LATE)
                  || (entry.status == RP_EARLY) || (entry.status == RP_DUPLICATE);

  // PORT RESTART
  // A restart of a port (a renumbering, or the port switched off or on) marks
  // every entry handed out before it, and an entry of the port's flows below the
  // mark is dropped like one of a disabled flow. The mark is compared from the
  // release pointer and lapses once the release passes it. A commit offered in
  // the cycle of the restart can still be taken, and the page buffer answers it
  // as flushed.
  // An entry handed out while its own flow was being flushed is decided as usual
  // but never committed. The page buffer drops the rows of a busy flow without a
  // no-page answer, so such a message could otherwise commit over a free page
  // once its flow is done. The other flows of the port commit as soon as their
  // own flush has ended.
  logic [NUM_PORTS-1:0]               port_restart_valid;
  logic [NUM_PORTS-1:0][LIST_IDX_W:0] port_restart_mark;
  logic [NUM_PORTS-1:0][LIST_IDX_W:0] port_restart_span;  // entries from the release to the mark
  logic [ LIST_IDX_W:0]               entry_age;
  logic                               entry_port_restarted;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_restart_span[port] = port_restart_mark[port] - release_ptr;
    end
  end

  assign entry_age = {1'b0, LIST_IDX_W'(p1.index - release_ptr[LIST_IDX_W-1:0])};
  assign entry_port_restarted = port_restart_valid[entry.port]
                            && (port_restart_span[entry.port] <= (LIST_IDX_W + 1)'(LIST_DEPTH))
                            && (entry_age < port_restart_span[entry.port]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_restart_valid <= '0;
    end else if (regs_dl_clear) begin
      port_restart_valid <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (pb_rp_port_restart[port]) begin
          port_restart_valid[port] <= 1'b1;
        end else if ((port_restart_span[port] == '0)
                     || (port_restart_span[port] > (LIST_IDX_W + 1)'(LIST_DEPTH))) begin
          port_restart_valid[port] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (pb_rp_port_restart[port]) begin
        port_restart_mark[port] <= ck_cm_entry_next;
      end
    end
  end

  // A commit already offered stays valid, and a disable that comes while it waits
  // marks it in the in-flight queue instead. A restart of its port withdraws it.
  assign entry_discard = ((ck_cm_discard[p1.index] && !commit_held) || entry_port_restarted)
                         && (judged || (entry.status == RP_FORMAT));

  always_comb begin
    for (int unsigned i = 0; i < FLIGHT_DEPTH; i++) begin
      flight_same[i] = flight_valid[i] && (flight_flow[i] == entry.flow);
    end
  end

  // A commit of the same frame leaves the frame-start state in place, so only a
  // window-only failure, which needs the run after that commit, waits for it.
  assign flow_wait = p1.entry && judged && !entry_discard
                     && (((flight_same & ~flight_current) != '0)
                         || ((flight_same != '0) && window_fail && window_only));

  // ENTRY OUTCOME
  // The window is judged first. Exactly one counter is raised, in the order of the
  // message checks, and only a failure of the window alone moves the run.
  always_comb begin
    p1_commit        = 1'b0;
    p1_restart       = 1'b0;
    p1_run_write     = 1'b0;
    p1_run           = run_count[entry.flow] + 2'd1;
    p1_flow_evt      = '0;
    p1_global_evt    = '0;
    p1_flow_evt.flow = entry.flow;
    if (!p1.entry) begin
      p1_global_evt = p1.excess_evt;
    end else if (entry.status == RP_REVISION) begin
      p1_global_evt = '{valid: 1'b1, id: GCNT_RX_REVISION};
    end else if (entry.status == RP_UNKNOWN) begin
      p1_global_evt = '{valid: 1'b1, id: GCNT_RX_UNKNOWN};
    end else if (entry.status == RP_TUNNEL) begin
      // Counted by the tunnel
    end else if (entry_discard) begin
      // Flow disabled in flight, counted nowhere
    end else if (entry.status == RP_FORMAT) begin
      p1_flow_evt.valid = 1'b1;
      p1_flow_evt.id    = CNT_DL_FORMAT;
    end else if (window_fail) begin
      if (window_only && (run_count[entry.flow] == RESTART_RUN)) begin
        p1_commit  = !entry.flushing;
        p1_restart = !entry.flushing;
      end else begin
        p1_flow_evt.valid = 1'b1;
        p1_flow_evt.id    = CNT_DL_SEQUENCE;
        p1_run_write      = window_only;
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
      p1_commit = !entry.flushing;
    end
  end

  assign p1_fire = p1_valid && !flow_wait && (!p1_flow_evt.valid || regs_rp_evt_ready[0]) &&
                   (!p1_commit || (pb_rp_commit_ready && commit_allowed));
  assign fetch_move = fetch_valid && (!p1_valid || p1_fire);

  assign rp_pb_commit_valid = p1_valid && p1_commit && !flow_wait && commit_allowed;
  assign rp_pb_commit.flow = entry.flow;
  assign rp_pb_commit.port = entry.port;
  assign rp_pb_commit.slot = entry.slot;
  assign rp_pb_commit.rfn = entry.rfn;
  assign rp_pb_commit.z = entry.z;
  assign rp_pb_commit.x = entry.x;
  assign cm_ck_release = release_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid        <= 1'b0;
      p1_valid           <= 1'b0;
      gen_index          <= '0;
      release_ptr        <= '0;
      cm_ck_frame_done   <= 1'b0;
      cm_ck_clear_valid  <= 1'b0;
      rp_regs_flow_evt   <= '0;
      rp_regs_global_evt <= '0;
    end else if (regs_dl_clear) begin
      fetch_valid        <= 1'b0;
      p1_valid           <= 1'b0;
      gen_index          <= '0;
      release_ptr        <= '0;
      cm_ck_frame_done   <= 1'b0;
      cm_ck_clear_valid  <= 1'b0;
      rp_regs_flow_evt   <= '0;
      rp_regs_global_evt <= '0;
    end else begin
      cm_ck_frame_done   <= p1_fire && p1.last;
      cm_ck_clear_valid  <= p1_fire && p1.entry;
      rp_regs_flow_evt   <= '0;
      rp_regs_global_evt <= '0;

      if (gen_go) begin
        gen_index <= gen_last ? '0 : gen_index + 1'b1;
      end
      if (gen_go) begin
        fetch_valid <= 1'b1;
      end else if (fetch_move) begin
        fetch_valid <= 1'b0;
      end
      if (fetch_move) begin
        p1_valid <= 1'b1;
      end else if (p1_fire) begin
        p1_valid <= 1'b0;
      end

      if (p1_fire) begin
        rp_regs_flow_evt[0]   <= p1_flow_evt;
        rp_regs_global_evt[0] <= p1_global_evt;
        if (p1.last) begin
          rp_regs_global_evt[1] <= p1.frame_evt;
          release_ptr           <= release_ptr + (LIST_IDX_W + 1)'(p1.listed);
        end
      end

      if (rsp && !rsp_discard) begin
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

  always_ff @(posedge clk) begin
    if (gen_go) begin
      fetch       <= gen_item;
      fetch_first <= (gen_index == '0);
    end
    if (fetch_move) begin
      p1 <= fetch;
    end
    if (p1_fire) begin
      cm_ck_clear_index <= p1.index;
    end
  end

  // TAGS, ENDS AND IN-FLIGHT QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr         <= '0;
      tag_rd         <= '0;
      tag_count      <= '0;
      end_wr         <= '0;
      end_rd         <= '0;
      end_count      <= '0;
      list_next      <= '0;
      frame_first    <= '0;
      no_page        <= '0;
      flight_wr      <= '0;
      flight_rd      <= '0;
      flight_count   <= '0;
      flight_valid   <= '0;
      flight_restart <= '0;
      flight_current <= '0;
      flight_discard <= '0;
    end else if (regs_dl_clear) begin
      tag_wr         <= '0;
      tag_rd         <= '0;
      tag_count      <= '0;
      end_wr         <= '0;
      end_rd         <= '0;
      end_count      <= '0;
      list_next      <= '0;
      frame_first    <= '0;
      no_page        <= '0;
      flight_wr      <= '0;
      flight_rd      <= '0;
      flight_count   <= '0;
      flight_valid   <= '0;
      flight_restart <= '0;
      flight_current <= '0;
      flight_discard <= '0;
    end else begin
      if (wr_cm_tag_valid) begin
        tag_wr <= tag_wr + 1'b1;
      end
      if (tag_pop) begin
        tag_rd <= tag_rd + 1'b1;
      end
      tag_count <= tag_count + (TAG_PTR_W + 1)'(wr_cm_tag_valid) - (TAG_PTR_W + 1)'(tag_pop);

      if (wr_cm_list_valid) begin
        list_next                 <= wr_cm_list_index + 1'b1;
        no_page[wr_cm_list_index] <= 1'b0;
      end
      if (tag_pop && pb_rp_wr_nopage) begin
        no_page[tag_mem[tag_rd]] <= 1'b1;
      end

      if (end_push) begin
        end_wr      <= end_wr + 1'b1;
        frame_first <= list_next;
      end
      if (gen_go && gen_last) begin
        end_rd <= end_rd + 1'b1;
      end
      end_count <= end_count + (END_PTR_W + 1)'(end_push) - (END_PTR_W + 1)'(gen_go && gen_last);

      // In-flight commits
      if (frame_advance) begin
        flight_current <= '0;
      end
      for (int unsigned i = 0; i < FLIGHT_DEPTH; i++) begin
        if (ck_cm_disable_valid && (flight_flow[i] == ck_cm_disable_flow)) begin
          flight_discard[i] <= 1'b1;
        end
      end
      if (rsp) begin
        flight_rd               <= flight_rd + 1'b1;
        flight_valid[flight_rd] <= 1'b0;
      end
      if (commit_take) begin
        flight_wr <= flight_wr + 1'b1;
        flight_valid[flight_wr] <= 1'b1;
        flight_restart[flight_wr] <= p1_restart;
        flight_current[flight_wr] <= !frame_advance;
        flight_discard[flight_wr] <= ck_cm_discard[p1.index]
                                     || (ck_cm_disable_valid && (entry.flow == ck_cm_disable_flow));
      end
      flight_count <= flight_count + (FLIGHT_PTR_W + 1)'(commit_take) - (FLIGHT_PTR_W + 1)'(rsp);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_cm_tag_valid) begin
      tag_mem[tag_wr] <= wr_cm_tag_index;
    end
    if (end_push) begin
      end_mem[end_wr] <= '{
          frame_end: wr_cm_end,
          first: frame_first,
          listed: MSG_CNT_W'(LIST_IDX_W'(list_next - frame_first))
      };
    end
    if (commit_take) begin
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
  logic       [FLOW_W-1:0] rsp_flow;
  logic       [FLOW_W-1:0] rsp_flow_next;
  logic       [ SEQ_W-1:0] rsp_seq;
  logic       [ SEQ_W-1:0] rsp_diff;
  logic                    rsp_update;
  seq_state_t              rsp_read;
  logic                    rsp_hit;
  seq_state_t              rsp_state;
  seq_state_t              seq_update;

  assign rsp_flow = flight_flow[flight_rd];
  assign rsp_flow_next = ((flight_count - (FLIGHT_PTR_W + 1)'(rsp)) == '0) ? entry.flow
                         : flight_flow[flight_rd + FLIGHT_PTR_W'(rsp)];
  assign rsp_seq = flight_seq[flight_rd];
  assign rsp_state = rsp_hit ? seq_written : rsp_read;
  assign rsp_diff = rsp_seq - rsp_state.last;
  assign rsp_update = rsp && !rsp_discard && (pb_rp_commit_rsp_result == COMMIT_ACCEPTED)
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
      if (regs_dl_clear || frame_advance) begin
        touched <= '0;
      end else if (rsp_update && flight_current[flight_rd]) begin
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

  logic run_clear;

  assign run_clear = rsp && !rsp_discard && (pb_rp_commit_rsp_result == COMMIT_ACCEPTED);

  // Flags and window failure runs stay in flops, as they are cleared for every
  // disabled flow at once. Only an accepted commit ends a run.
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
          if (rsp_update && (rsp_flow == FLOW_W'(f))) begin
            seq_known[f] <= 1'b1;
            if (!touched[f] && flight_current[flight_rd] && !frame_advance) begin
              start_known[f] <= seq_known[f];
            end
          end
          if (run_clear && (rsp_flow == FLOW_W'(f))) begin
            run_count[f] <= '0;
          end else if (p1_fire && p1_run_write && (entry.flow == FLOW_W'(f))) begin
            run_count[f] <= p1_run;
          end
        end
      end
    end
  end

endmodule
