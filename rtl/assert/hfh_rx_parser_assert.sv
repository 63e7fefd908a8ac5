// Protocol and ordering checks of the downlink receive parser.
module hfh_rx_parser_assert
  import hfh_pkg::*;
  import hfh_rx_parser_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              regs_dl_clear,
    input logic                              pb_busy,
    input hfh_dl_flow_ctl_t [ NUM_FLOWS-1:0] regs_dl_flow_ctl,
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_port_time_t   [ NUM_PORTS-1:0] tim_tx_port_time,        // only the BF start
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [ NUM_PORTS-1:0] pb_rp_port_restart,
    input logic             [ NUM_FLOWS-1:0] pb_rp_flow_busy,
    input logic                              mac_hfh_rx_tvalid,
    input logic                              hfh_mac_rx_tready,
    input logic                              rp_pb_wr_valid,
    input logic                              pb_rp_wr_ready,
    input hfh_ring_wr_t                      rp_pb_wr,
    input logic                              pb_rp_wr_done,
    input logic                              rp_pb_vq_valid,
    input logic                              pb_rp_vq_ready,
    input logic             [    FLOW_W-1:0] rp_pb_vq_flow,
    input logic             [MSG_SLOT_W-1:0] rp_pb_vq_slot,
    input logic                              pb_rp_vq_rsp_valid,
    input logic                              rp_pb_commit_valid,
    input logic                              pb_rp_commit_ready,
    input hfh_commit_t                       rp_pb_commit,
    input logic                              pb_rp_commit_rsp_valid,
    input logic             [           1:0] regs_rp_evt_ready,
    input hfh_flow_evt_t    [           1:0] rp_regs_flow_evt,
    input hfh_global_evt_t  [           1:0] rp_regs_global_evt,
    input logic                              rp_tn_cw_valid,
    input logic                              tn_rp_cw_ready,
    input hfh_cw_rx_beat_t                   rp_tn_cw,
    input logic                              rp_tn_frame_valid,
    input logic                              wr_cm_list_valid,
    input logic                              wr_cm_end_valid,
    input logic                              cm_wr_end_ready,
    input logic                              cm_ck_frame_done,
    input logic             [  LIST_IDX_W:0] cm_ck_release,
    input logic                              wk_ck_valid,
    input logic                              ck_wk_ready,
    input logic                              ck_wr_valid,
    input logic                              wr_ck_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_rp_desc_t                      wk_ck_desc,
    input hfh_rp_msg_t                       ck_wr_msg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_W = 16;

  // OUTSTANDING REQUESTS
  logic [COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] queries_open;
  logic [COUNT_W-1:0] commits_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open  <= '0;
      queries_open <= '0;
      commits_open <= '0;
    end else if (regs_dl_clear) begin
      writes_open  <= '0;
      queries_open <= '0;
      commits_open <= '0;
    end else begin
      writes_open  <= writes_open + COUNT_W'(rp_pb_wr_valid && pb_rp_wr_ready)
                      - COUNT_W'(pb_rp_wr_done);
      queries_open <= queries_open + COUNT_W'(rp_pb_vq_valid && pb_rp_vq_ready)
                      - COUNT_W'(pb_rp_vq_rsp_valid);
      commits_open <= commits_open + COUNT_W'(rp_pb_commit_valid && pb_rp_commit_ready)
                      - COUNT_W'(pb_rp_commit_rsp_valid);
    end
  end

  // INGRESS
  a_tready_held_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    (regs_dl_clear || pb_busy) |-> !hfh_mac_rx_tready);

  // REQUESTS HELD UNTIL TAKEN
  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_pb_wr_valid && !pb_rp_wr_ready) |=> (rp_pb_wr_valid && $stable(
      rp_pb_wr
  )));

  a_query_stable :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_pb_vq_valid && !pb_rp_vq_ready)
    |=> (rp_pb_vq_valid && $stable(
      rp_pb_vq_flow
  ) && $stable(
      rp_pb_vq_slot
  )));

  // A restart of the commit's port withdraws it
  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_pb_commit_valid && !pb_rp_commit_ready && !pb_rp_port_restart[rp_pb_commit.port])
    |=> (rp_pb_commit_valid && $stable(
      rp_pb_commit
  )));

  // COMMITS WITHHELD AT A RESTART
  // From the cycle after a port restarts until a flow of the port is freed, no
  // commit of that flow is taken, because its rows may have met the flush and
  // its pages may be free. A commit taken in the cycle of the restart is
  // answered as flushed.
  logic [NUM_FLOWS-1:0] freeing_open;
  logic [NUM_PORTS-1:0] port_freeing;  // a flow of the port is still being freed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freeing_open <= '0;
    end else if (regs_dl_clear) begin
      freeing_open <= '0;
    end else begin
      for (int unsigned index = 0; index < NUM_FLOWS; index++) begin
        if (regs_dl_flow_ctl[index].enable && pb_rp_port_restart[regs_dl_flow_ctl[index].port]) begin
          freeing_open[index] <= 1'b1;
        end else if (!pb_rp_flow_busy[index]) begin
          freeing_open[index] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    port_freeing = '0;
    for (int unsigned index = 0; index < NUM_FLOWS; index++) begin
      if (freeing_open[index]) begin
        port_freeing[regs_dl_flow_ctl[index].port] = 1'b1;
      end
    end
  end

  a_no_commit_while_freeing :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_pb_commit_valid && pb_rp_commit_ready) |-> !freeing_open[rp_pb_commit.flow])
  else $error("commit taken for flow %0d while it is freed", rp_pb_commit.flow);

  // A flow whose own flush has ended commits while another flow of its port is freed
  c_commit_beside_freeing :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    rp_pb_commit_valid && pb_rp_commit_ready && port_freeing[rp_pb_commit.port]);

  // COMMITS BEFORE THE NUMBERING
  // No BF of a port has a number before its numbering starts a BF, so no
  // message of its flows may commit until then.
  logic [NUM_PORTS-1:0] port_numbered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_numbered <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (tim_tx_port_time[port].bf_start) begin
          port_numbered[port] <= 1'b1;
        end
      end
    end
  end

  a_no_commit_unnumbered :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_pb_commit_valid |-> port_numbered[rp_pb_commit.port])
  else $error("commit offered for port %0d before its numbering started a BF", rp_pb_commit.port);

  a_write_has_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_pb_wr_valid |-> (rp_pb_wr.byte_enable != '0));

  // ANSWERS MATCH REQUESTS
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    pb_rp_wr_done |-> (writes_open != '0));

  a_query_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    pb_rp_vq_rsp_valid |-> (queries_open != '0));

  a_commit_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    pb_rp_commit_rsp_valid |-> (commits_open != '0));

  // EVENTS
  for (genvar i = 0; i < 2; i++) begin : g_events
    a_flow_event_id :
    assert property (@(posedge clk) disable iff (!rst_n)
      rp_regs_flow_evt[i].valid
      |-> (rp_regs_flow_evt[i].id inside {CNT_DL_ACCEPTED, CNT_DL_LATE, CNT_DL_EARLY,
                                          CNT_DL_DUPLICATE, CNT_DL_SEQUENCE, CNT_DL_FORMAT}));

    a_global_event_id :
    assert property (@(posedge clk) disable iff (!rst_n)
      rp_regs_global_evt[i].valid
      |-> (rp_regs_global_evt[i].id inside {GCNT_RX_BAD_FRAME, GCNT_RX_FILTERED,
                                            GCNT_RX_OVERSIZE, GCNT_RX_RUNT,
                                            GCNT_RX_CHAIN_OVERRUN, GCNT_RX_EXCESS_MSG,
                                            GCNT_RX_UNKNOWN, GCNT_RX_REVISION,
                                            GCNT_POOL_EXHAUSTED}));
  end

  // COUNTER QUEUE ROOM
  a_check_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) rp_regs_flow_evt[0].valid |-> $past(
      regs_rp_evt_ready[0]
  ))
  else $error("message check event raised into a queue without room");

  a_commit_offer_room :
  assert property (@(posedge clk) disable iff (!rst_n) rp_pb_commit_valid && !$past(
      rp_pb_commit_valid && !pb_rp_commit_ready
  ) |-> regs_rp_evt_ready[1])
  else $error("commit offered while its result queue lacks room");

  // TUNNEL STREAM
  logic tunnel_open;  // a control-word message has begun and not ended

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tunnel_open <= 1'b0;
    end else if (regs_dl_clear) begin
      tunnel_open <= 1'b0;
    end else if (rp_tn_cw_valid && tn_rp_cw_ready) begin
      tunnel_open <= !rp_tn_cw.last;
    end
  end

  a_tunnel_stable :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_tn_cw_valid && !tn_rp_cw_ready) |=> (rp_tn_cw_valid && $stable(
      rp_tn_cw
  )));

  a_tunnel_first :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    rp_tn_cw_valid |-> (rp_tn_cw.first == !tunnel_open));

  a_tunnel_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rp_tn_cw_valid && !rp_tn_cw.last) |-> (rp_tn_cw.nbytes == 6'(AXIS_BYTES) && !rp_tn_cw.dropped));

  a_tunnel_frame_between_messages :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    rp_tn_frame_valid |-> (!tunnel_open && !rp_tn_cw_valid));

  // FRAMES AND ENTRIES IN FLIGHT
  // Entries count from their list write to the release at their frame's last
  // decision, frames from their end record to that decision.
  logic [LIST_IDX_W:0] entries_listed;
  logic [3:0] frames_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_listed <= '0;
      frames_open    <= '0;
    end else if (regs_dl_clear) begin
      entries_listed <= '0;
      frames_open    <= '0;
    end else begin
      entries_listed <= entries_listed + (LIST_IDX_W + 1)'(wr_cm_list_valid);
      frames_open    <= frames_open + 4'(wr_cm_end_valid && cm_wr_end_ready)
                        - 4'(cm_ck_frame_done);
    end
  end

  a_entries_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    ((entries_listed - cm_ck_release) <= (LIST_IDX_W + 1)'(LIST_DEPTH)));

  a_frames_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (frames_open <= 4'(FRAMES_IN_FLIGHT)));

  // MESSAGE ENDS OF THE WALKER AND THE WRITER
  // The walker steps to the next header by the whole payload size, while the writer
  // writes or skips a message by its data byte count. Every descriptor reaches the
  // writer in order, so the two are paired through a queue.
  localparam int unsigned SIZE_QUEUE_DEPTH = 32;
  localparam int unsigned SIZE_PTR_W = 5;
  localparam int unsigned END_W = OFFSET_W + 1;
  localparam int unsigned FIELD_SPAN = 2 ** FRAME_LEN_W;  // above any MAX_DATA_FIELD

  logic              [  OFFSET_W-1:0] walked_offset [SIZE_QUEUE_DEPTH];
  logic              [          15:0] walked_payload[SIZE_QUEUE_DEPTH];
  logic              [SIZE_PTR_W-1:0] walked_wr;
  logic              [SIZE_PTR_W-1:0] walked_rd;
  logic              [  SIZE_PTR_W:0] walked_count;
  logic                               walked;
  logic                               loaded;
  logic                               loaded_tunnel;
  logic              [     END_W-1:0] walker_end;
  logic              [     END_W-1:0] writer_end;
  logic              [     END_W-1:0] data_start;
  /* verilator lint_off UNUSEDSIGNAL */
  hfh_rp_cw_fields_t                  loaded_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  assign walked = wk_ck_valid && ck_wk_ready && !wk_ck_desc.end_marker;
  assign loaded = ck_wr_valid && wr_ck_ready && !ck_wr_msg.end_marker;
  assign loaded_tunnel = (ck_wr_msg.entry.status == RP_TUNNEL);
  assign loaded_fields = ck_wr_msg.ring_byte[$bits(hfh_rp_cw_fields_t)-1:0];
  assign data_start = END_W'(ck_wr_msg.data_offset);
  assign walker_end = END_W'(walked_offset[walked_rd]) - END_W'(MSG_HDR_BYTES)
                      + END_W'(walked_payload[walked_rd]);
  assign writer_end = data_start + END_W'(ck_wr_msg.data_bytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_wr    <= '0;
      walked_rd    <= '0;
      walked_count <= '0;
    end else if (regs_dl_clear) begin
      walked_wr    <= '0;
      walked_rd    <= '0;
      walked_count <= '0;
    end else begin
      if (walked) begin
        walked_offset[walked_wr]  <= wk_ck_desc.data_offset;
        walked_payload[walked_wr] <= wk_ck_desc.header.payload_size;
        walked_wr                 <= walked_wr + 1'b1;
      end
      if (loaded) begin
        walked_rd <= walked_rd + 1'b1;
      end
      walked_count <= walked_count + (SIZE_PTR_W + 1)'(walked) - (SIZE_PTR_W + 1)'(loaded);
    end
  end

  a_walked_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    walked_count <= (SIZE_PTR_W + 1)'(SIZE_QUEUE_DEPTH));

  a_message_offset_agrees :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    loaded |-> ((walked_count != '0) && (ck_wr_msg.data_offset == walked_offset[walked_rd])))
  else $error("writer took a message that the walker did not pass at that offset");

  // A payload size below 8 ends before the data, and a count that saturates must
  // still reach past the longest data field.
  a_message_end_agrees :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (loaded && !loaded_tunnel)
    |-> ((writer_end == ((walker_end < data_start) ? data_start : walker_end))
         || ((writer_end >= END_W'(FIELD_SPAN)) && (writer_end <= walker_end))))
  else $error("writer skips a message to %0d, walker to %0d", writer_end, walker_end);

  a_tunnel_size_agrees :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (loaded && loaded_tunnel)
    |-> ({loaded_fields.payload_high, ck_wr_msg.data_bytes} == walked_payload[walked_rd]));

  // ACCESS RIGHT AFTER A DOWNLINK RESET
  c_tready_after_clear :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(
      regs_dl_clear
  ) && mac_hfh_rx_tvalid && hfh_mac_rx_tready);

endmodule

bind hfh_rx_parser hfh_rx_parser_assert u_rx_parser_assert (.*);

// Commits and responses of entries discarded by a flow disable.
module hfh_rx_parser_discard_assert (
    input logic clk,
    input logic rst_n,
    input logic regs_dl_clear,
    input logic rp_pb_commit_valid,
    input logic entry_discard,
    input logic rsp,
    input logic rsp_discard,
    input logic rsp_update,
    input logic run_clear
);

  a_no_discarded_commit :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    rp_pb_commit_valid |-> !entry_discard);

  a_discarded_response_moves_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rsp && rsp_discard) |-> (!rsp_update && !run_clear));

endmodule

bind hfh_rx_parser_commit hfh_rx_parser_discard_assert u_discard_assert (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_dl_clear     (regs_dl_clear),
    .rp_pb_commit_valid(rp_pb_commit_valid),
    .entry_discard     (entry_discard),
    .rsp               (rsp),
    .rsp_discard       (rsp_discard),
    .rsp_update        (rsp_update),
    .run_clear         (run_clear)
);

// Beats that the writer releases ahead of a message's data.
module hfh_rx_parser_writer_assert
  import hfh_rx_parser_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         regs_dl_clear,
    input logic                         load,
    input logic                         load_tunnel,
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_rp_msg_t                  ck_wr_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         frame_ending,
    input logic        [BEAT_IDX_W-1:0] consume,
    input logic        [BEAT_IDX_W-1:0] front_index
);

  logic                  rows_start;
  logic [BEAT_IDX_W-1:0] data_beat;

  assign rows_start = load && !ck_wr_msg.end_marker
                      && ((ck_wr_msg.write && (ck_wr_msg.data_bytes != '0)) || load_tunnel);
  assign data_beat = ck_wr_msg.data_offset[OFFSET_W-1:5];

  // The load of a frame's first message meets the release of the previous frame
  a_data_not_released :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dl_clear)
    (rows_start && !frame_ending) |-> ((consume <= data_beat) && (front_index <= data_beat)))
  else $error("beat %0d of a message's data released before it was written", data_beat);

endmodule

bind hfh_rx_parser_writer hfh_rx_parser_writer_assert u_writer_assert (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_dl_clear(regs_dl_clear),
    .load         (load),
    .load_tunnel  (load_tunnel),
    .ck_wr_msg    (ck_wr_msg),
    .frame_ending (state == WR_END),
    .consume      (consume),
    .front_index  (front_index)
);

// Pages under the parser's accepted commits, bound into hfh_top because the
// check ties the parser's commits to the page buffer's map.
/* verilator lint_off SYNCASYNCNET */
module hfh_rx_parser_page_assert
  import hfh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pb_busy,
    input logic rp_pb_commit_valid,
    input logic pb_rp_commit_ready,
    input hfh_commit_t rp_pb_commit,
    input logic pb_rp_commit_rsp_valid,
    input hfh_commit_result_e pb_rp_commit_rsp_result,
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_dl_flow_fmt_t regs_rp_commit_fmt,  // only the slot stride
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_FLOWS-1:0][MAP_W-1:0] regs_dl_map_base,
    input logic map_write_valid,
    input logic [MAP_W-1:0] map_write_entry,
    input logic [3:0] map_write_count,  // entries of a free from map_write_entry on
    input logic map_write_mapped,
    input logic [PAGE_W-1:0] map_write_page
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned COMMIT_BYTE_W = MSG_SLOT_W + MSG_BYTE_W;

  // MAP SHADOW
  logic [MAP_ENTRIES-1:0] entry_mapped;
  logic [     PAGE_W-1:0] entry_page   [MAP_ENTRIES];
  logic [  NUM_PAGES-1:0] page_mapped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_mapped <= '0;
      page_mapped  <= '0;
    end else if (pb_busy) begin
      entry_mapped <= '0;
      page_mapped  <= '0;
    end else if (map_write_valid) begin
      if (map_write_mapped && !entry_mapped[map_write_entry]) begin
        entry_mapped[map_write_entry] <= 1'b1;
        entry_page[map_write_entry]   <= map_write_page;
        page_mapped[map_write_page]   <= 1'b1;
      end else if (!map_write_mapped) begin
        for (int index = 0; index < int'(map_write_count); index++) begin
          if (entry_mapped[MAP_W'(int'(map_write_entry) + index)]) begin
            entry_mapped[MAP_W'(int'(map_write_entry) + index)]             <= 1'b0;
            page_mapped[entry_page[MAP_W'(int'(map_write_entry) + index)]] <= 1'b0;
          end
        end
      end
    end
  end

  // COMMITS IN FLIGHT
  // The commit stage reads the format of the entry that it offers, so the
  // format read data belongs to the commit in the cycle it is taken.
  logic [        MAP_W-1:0] queue_entry [QUEUE_DEPTH];
  logic [              3:0] queue_wr;
  logic [              3:0] queue_rd;
  logic [              4:0] queue_count;
  logic [COMMIT_BYTE_W-1:0] commit_byte;
  logic [        MAP_W-1:0] head_entry;
  logic                     take;
  logic                     answer;

  assign commit_byte = COMMIT_BYTE_W'(rp_pb_commit.slot)
                       * COMMIT_BYTE_W'(regs_rp_commit_fmt.slot_bytes);
  assign take = rp_pb_commit_valid && pb_rp_commit_ready;
  assign answer = pb_rp_commit_rsp_valid && (queue_count != '0);
  assign head_entry = queue_entry[queue_rd];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr    <= '0;
      queue_rd    <= '0;
      queue_count <= '0;
    end else if (pb_busy) begin
      queue_wr    <= '0;
      queue_rd    <= '0;
      queue_count <= '0;
    end else begin
      if (take) begin
        queue_entry[queue_wr] <= regs_dl_map_base[rp_pb_commit.flow] + MAP_W'(commit_byte >> 8);
        queue_wr              <= queue_wr + 1'b1;
      end
      if (answer) begin
        queue_rd <= queue_rd + 1'b1;
      end
      queue_count <= queue_count + 5'(take) - 5'(answer);
    end
  end

  // A commit is accepted only over a page that its message's rows were written
  // into and that is still mapped, so never over a page that a flush freed.
  a_commit_over_mapped_page :
  assert property (@(posedge clk) disable iff (!rst_n || pb_busy)
    (answer && (pb_rp_commit_rsp_result == COMMIT_ACCEPTED))
    |-> (entry_mapped[head_entry] && page_mapped[entry_page[head_entry]]))
  else $error("commit accepted over a free page");

endmodule

bind hfh_top hfh_rx_parser_page_assert u_rx_parser_page_assert (
    .clk                    (clk),
    .rst_n                  (rst_n_sync),
    .pb_busy                (pb_busy),
    .rp_pb_commit_valid     (rp_pb_commit_valid),
    .pb_rp_commit_ready     (pb_rp_commit_ready),
    .rp_pb_commit           (rp_pb_commit),
    .pb_rp_commit_rsp_valid (pb_rp_commit_rsp_valid),
    .pb_rp_commit_rsp_result(pb_rp_commit_rsp_result),
    .regs_rp_commit_fmt     (regs_dl_fmt[DL_FMT_COMMIT]),
    .regs_dl_map_base       (regs_dl_map_base),
    .map_write_valid        (u_page_buffer.u_dl_map.entry_write),
    .map_write_entry        (u_page_buffer.u_dl_map.op_decide.entry),
    .map_write_count        (u_page_buffer.u_dl_map.op_decide.count),
    .map_write_mapped       (u_page_buffer.u_dl_map.entry_next.mapped),
    .map_write_page         (u_page_buffer.u_dl_map.entry_next.page)
);

// Valid bits set before a port's numbering has begun, bound into hfh_top
// because the check ties the parser's commits to the page buffer's answers
// and the parser's numbering flags to the playout's.
module hfh_rx_parser_numbering_assert
  import hfh_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pb_busy,
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_port_time_t     [NUM_PORTS-1:0] tim_tx_port_time,         // only the BF start
    input hfh_commit_t                        rp_pb_commit,             // only the port
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               rp_pb_commit_valid,
    input logic                               pb_rp_commit_ready,
    input logic                               pb_rp_commit_rsp_valid,
    input hfh_commit_result_e                 pb_rp_commit_rsp_result,
    input logic               [NUM_PORTS-1:0] parser_numbering,
    input logic               [NUM_PORTS-1:0] playout_numbering
);

  localparam int unsigned QUEUE_DEPTH = 16;

  logic [NUM_PORTS-1:0] port_numbered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_numbered <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (tim_tx_port_time[port].bf_start) begin
          port_numbered[port] <= 1'b1;
        end
      end
    end
  end

  // The parser keeps its own copy of the flag that the playout keeps
  a_numbering_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) parser_numbering == playout_numbering)
  else $error("parser and playout disagree on which ports are numbered");

  // COMMITS IN FLIGHT
  logic [QUEUE_DEPTH-1:0] queue_unnumbered;
  logic [            3:0] queue_wr;
  logic [            3:0] queue_rd;
  logic [            4:0] queue_count;
  logic                   take;
  logic                   answer;

  assign take   = rp_pb_commit_valid && pb_rp_commit_ready;
  assign answer = pb_rp_commit_rsp_valid && (queue_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr    <= '0;
      queue_rd    <= '0;
      queue_count <= '0;
    end else if (pb_busy) begin
      queue_wr    <= '0;
      queue_rd    <= '0;
      queue_count <= '0;
    end else begin
      if (take) begin
        queue_unnumbered[queue_wr] <= !port_numbered[rp_pb_commit.port];
        queue_wr                   <= queue_wr + 1'b1;
      end
      if (answer) begin
        queue_rd <= queue_rd + 1'b1;
      end
      queue_count <= queue_count + 5'(take) - 5'(answer);
    end
  end

  // An accepted commit is the one that sets its message's valid bit
  a_no_valid_bit_unnumbered :
  assert property (@(posedge clk) disable iff (!rst_n || pb_busy)
    (answer && (pb_rp_commit_rsp_result == COMMIT_ACCEPTED)) |-> !queue_unnumbered[queue_rd])
  else $error("valid bit set for a commit taken before its port's numbering started a BF");

endmodule

bind hfh_top hfh_rx_parser_numbering_assert u_rx_parser_numbering_assert (
    .clk                    (clk),
    .rst_n                  (rst_n_sync),
    .pb_busy                (pb_busy),
    .tim_tx_port_time       (tim_tx_port_time),
    .rp_pb_commit           (rp_pb_commit),
    .rp_pb_commit_valid     (rp_pb_commit_valid),
    .pb_rp_commit_ready     (pb_rp_commit_ready),
    .pb_rp_commit_rsp_valid (pb_rp_commit_rsp_valid),
    .pb_rp_commit_rsp_result(pb_rp_commit_rsp_result),
    .parser_numbering       (u_rx_parser.u_check.numbering_q),
    .playout_numbering      (u_dl_transmit.u_playout.numbering_q)
);
