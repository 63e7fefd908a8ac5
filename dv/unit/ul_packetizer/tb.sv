module tb;
  import hfh_pkg::*;
  import hfh_flow_cfg_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT SIGNALS
  hfh_eth_cfg_t                     regs_eth_cfg;
  hfh_ul_flow_cfg_t [NUM_FLOWS-1:0] flow_cfg;  // formats the descriptors carry
  logic                             regs_ul_clear;
  logic                             dm_pk_desc_valid;
  logic                             pk_dm_desc_ready;
  hfh_ul_pick_t                     dm_pk_desc;
  logic                             dm_pk_data_valid;
  logic                             pk_dm_data_ready;
  hfh_msg_beat_t                    dm_pk_data;
  logic                             hfh_mac_tx_tvalid;
  logic                             mac_hfh_tx_tready;
  logic [AXIS_W-1:0]                hfh_mac_tx_tdata;
  logic [AXIS_KEEP_W-1:0]           hfh_mac_tx_tkeep;
  logic                             hfh_mac_tx_tlast;
  logic                             pk_sch_room;
  logic [5:0]                       cp_held_beats = '0;  // beats the compressor model holds
  logic                             pk_regs_idle;
  hfh_flow_evt_t                    pk_regs_evt;
  hfh_global_evt_t                  pk_regs_global_evt;
  hfh_flow_evt_t                    pk_regs_deadline_evt;
  logic [UL_TICK_W-1:0]             tick;
  logic                             evt_ready;

  hfh_ul_packetizer u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_eth_cfg      (regs_eth_cfg),
    .regs_ul_clear     (regs_ul_clear),
    .sch_pk_tick       (tick),
    .dm_pk_desc_valid  (dm_pk_desc_valid),
    .pk_dm_desc_ready  (pk_dm_desc_ready),
    .dm_pk_desc        (dm_pk_desc),
    .dm_pk_data_valid  (dm_pk_data_valid),
    .pk_dm_data_ready  (pk_dm_data_ready),
    .dm_pk_data        (dm_pk_data),
    .cp_pk_held_beats  (cp_held_beats),
    .hfh_mac_tx_tvalid (hfh_mac_tx_tvalid),
    .mac_hfh_tx_tready (mac_hfh_tx_tready),
    .hfh_mac_tx_tdata  (hfh_mac_tx_tdata),
    .hfh_mac_tx_tkeep  (hfh_mac_tx_tkeep),
    .hfh_mac_tx_tlast  (hfh_mac_tx_tlast),
    .pk_sch_room       (pk_sch_room),
    .pk_regs_idle      (pk_regs_idle),
    .pk_regs_evt       (pk_regs_evt),
    .pk_regs_global_evt(pk_regs_global_evt),
    .pk_regs_deadline_evt(pk_regs_deadline_evt),
    .regs_pk_evt_ready (evt_ready)
  );

  // TEST STATE
  typedef byte unsigned byte_q_t[$];

  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned HDR_TOTAL_BYTES = ECPRI_HDR_BYTES + MSG_HDR_BYTES;

  typedef struct {
    hfh_ul_pick_t desc;
    byte_q_t      data;
    longint       desc_cycle;   // descriptor handshake
    longint       first_cycle;  // first data beat handshake
    longint       last_cycle;   // last data beat handshake
  } msg_t;

  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint      cycle = 0;
  longint      watchdog_limit = 400_000;

  int unsigned tready_pct = 100;
  int unsigned data_valid_pct = 100;
  int unsigned desc_valid_pct = 100;
  int unsigned desc_lead_max = 0;  // extra cycles a descriptor is held back
  int unsigned data_lag = 0;  // cycles from a descriptor to its message's first beat
  bit          feed_stop = 1'b0;

  msg_t        feed_q[$];   // not yet offered
  msg_t        data_q[$];   // descriptor out, data pending
  msg_t        sent_q[$];   // every message handed over, in order
  int unsigned frames_seen = 0;
  int unsigned msgs_seen = 0;
  int unsigned chained_seen = 0;
  int unsigned padded_seen = 0;
  int unsigned full_count_seen = 0;
  int unsigned sent_events[NUM_FLOWS];
  int unsigned iq_seen[NUM_FLOWS];  // IQ messages taken by the MAC
  int unsigned seq_next[NUM_FLOWS];
  int unsigned cw_pct = 10;  // share of control-word messages
  int unsigned cw_words_max = 63;
  int unsigned cw_seq_next[NUM_PORTS];
  int unsigned cw_events[NUM_PORTS];
  int unsigned cw_seen[NUM_PORTS];
  int unsigned cw_chained_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // BF TICKS
  // One tick per 87 cycles, from a random start so the count wraps in some seeds. A
  // resynchronizing pulse steps the tick in the cycle it is requested for and restarts the
  // 87 cycles from there. The value seen in a cycle is the tick of that cycle.
  int unsigned tick_phase = 0;
  bit          tick_pulse = 1'b0;
  int unsigned tick_pulses = 0;

  initial tick = UL_TICK_W'($urandom);

  always @(posedge clk) begin
    if (tick_pulse) begin
      tick_pulse <= 1'b0;
      tick_pulses++;
      tick_phase <= 0;
      tick <= tick + 1'b1;
    end else if (tick_phase == BF_CYCLES - 1) begin
      tick_phase <= 0;
      tick <= tick + 1'b1;
    end else begin
      tick_phase <= tick_phase + 1;
    end
  end

  // ETHERNET WRITES
  // Each write applies from the cycle stamp it is made in. A frame is checked against the
  // setting of the cycle its first header was built, and each append against the setting of
  // the cycle its decision was made, the header of the message before.
  hfh_eth_cfg_t eth_history[$];
  longint       eth_history_from[$];
  bit           eth_writes = 1'b0;
  int unsigned  eth_write_count = 0;
  int unsigned  frames_vlan = 0;
  int unsigned  frames_mixed = 0;  // frames with a write between their first and last data beat

  function automatic hfh_eth_cfg_t eth_at(input longint at);
    if (!eth_writes) return regs_eth_cfg;
    for (int i = eth_history.size() - 1; i >= 0; i--) begin
      if (eth_history_from[i] <= at) return eth_history[i];
    end
    return eth_history[0];
  endfunction

  task automatic eth_write(input hfh_eth_cfg_t value);
    @(negedge clk);
    regs_eth_cfg = value;
    eth_history.push_back(value);
    eth_history_from.push_back(cycle);
    eth_write_count++;
  endtask

  // COUNTER QUEUE
  // The register block's queue for the packetizer's events holds four, has room while it holds
  // two or fewer, and counts one event per cycle except in the cycles that register reads of
  // the counter RAM take, one in every read_gap cycles (none at 0).
  int unsigned evt_held = 0;
  int unsigned read_gap = 0;
  int unsigned read_phase = 0;

  assign evt_ready = (evt_held <= 2);

  always @(posedge clk) begin
    bit read_cycle;
    int unsigned held_next;
    read_cycle = (read_gap != 0) && (read_phase == 0);
    read_phase = (read_gap != 0) ? (read_phase + 1) % read_gap : 0;
    held_next = evt_held + int'(pk_regs_evt.valid) - int'((evt_held != 0) && !read_cycle);
    if (!rst_n) held_next = 0;
    if (held_next > 4) fail($sformatf("%0d events in the counter queue", held_next));
    evt_held <= held_next;
  end

  // A descriptor's deadline lies a few ticks either side of its handover
  int unsigned deadline_ahead_max = 6;
  int unsigned deadline_expected[NUM_FLOWS];
  int unsigned deadline_events[NUM_FLOWS];
  int unsigned deadline_total = 0;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("watchdog: no finish after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(input string text);
    errors++;
    if (errors < 20) begin
      $display("%0t ERROR %s", $time, text);
    end
  endtask

  // STIMULUS
  // Control-word message of a port, S words of t bytes, t one of the Tcw / 8 of the options
  function automatic msg_t make_cw_msg(input int unsigned port, input int unsigned tcw_bytes,
                                       input int unsigned words);
    msg_t msg;
    msg.desc = '0;
    msg.desc.flow = FLOW_W'(port);
    msg.desc.cw = 1'b1;
    msg.desc.port = PORT_W'(port);
    msg.desc.seq = SEQ_W'(cw_seq_next[port]);
    cw_seq_next[port]++;
    msg.desc.rfn = 8'($urandom);
    msg.desc.z = Z_W'($urandom_range(149));
    msg.desc.x = X_W'(64 * $urandom_range(3));
    msg.desc.data_bytes = MSG_BYTE_W'(tcw_bytes * words);
    msg.desc.width = WIDTH_W'(tcw_bytes);
    msg.desc.n_log2 = NLOG_W'(CW_NLOG2);
    msg.data.delete();
    for (int unsigned b = 0; b < tcw_bytes * words; b++) begin
      msg.data.push_back(8'($urandom));
    end
    msg.desc_cycle = -1;
    msg.first_cycle = -1;
    return msg;
  endfunction

  function automatic int unsigned random_tcw_bytes();
    int unsigned sizes[7] = '{1, 2, 4, 5, 8, 10, 16};
    return sizes[$urandom_range(6)];
  endfunction

  function automatic msg_t make_msg(input int unsigned flow, input int unsigned data_bytes);
    msg_t msg;
    if ($urandom_range(99) < cw_pct) begin
      int unsigned tcw_bytes;
      int unsigned words;
      tcw_bytes = random_tcw_bytes();
      words = data_bytes / tcw_bytes;
      words = (words < 1) ? 1 : (words > cw_words_max) ? cw_words_max : words;
      return make_cw_msg($urandom_range(NUM_PORTS - 1), tcw_bytes, words);
    end
    msg.desc = '0;
    msg.desc.flow = FLOW_W'(flow);
    msg.desc.cw = 1'b0;
    msg.desc.port = PORT_W'(flow_cfg[flow].port);
    msg.desc.ring_idx = UL_RING_W'($urandom);
    msg.desc.bf_count = UL_BFCNT_W'($urandom);
    msg.desc.seq = SEQ_W'(seq_next[flow]);
    seq_next[flow]++;
    msg.desc.rfn = 8'($urandom);
    msg.desc.z = Z_W'($urandom_range(149));
    msg.desc.x = X_W'($urandom);
    msg.desc.data_bytes = MSG_BYTE_W'(data_bytes);
    msg.desc.compressed = flow_cfg[flow].compressed;
    msg.desc.width = flow_cfg[flow].width;
    msg.desc.mantissa = flow_cfg[flow].mantissa;
    msg.desc.samples = flow_cfg[flow].samples;
    msg.desc.n_log2 = flow_cfg[flow].n_log2;
    for (int unsigned b = 0; b < data_bytes; b++) begin
      msg.data.push_back(8'($urandom));
    end
    msg.desc_cycle = -1;
    msg.first_cycle = -1;
    return msg;
  endfunction

  // Format byte and data bytes of a flow's message from the message layout
  function automatic byte unsigned format_byte(input int unsigned flow);
    if (flow_cfg[flow].compressed) begin
      return 8'h80 | 8'(flow_cfg[flow].mantissa);
    end
    return 8'(flow_cfg[flow].width);
  endfunction

  function automatic int unsigned wire_bytes(input int unsigned flow);
    int unsigned samples;
    int unsigned bytes;
    samples = flow_cfg[flow].samples << flow_cfg[flow].n_log2;
    if (!flow_cfg[flow].compressed) begin
      return (2 * flow_cfg[flow].width * samples + 7) / 8;
    end
    bytes = 0;
    for (int unsigned first = 0; first < samples; first += 12) begin
      int unsigned count;
      count = (samples - first < 12) ? samples - first : 12;
      bytes += 1 + (2 * count * flow_cfg[flow].mantissa + 7) / 8;
    end
    return bytes;
  endfunction

  task automatic queue_msgs(input int unsigned count, input int unsigned min_bytes,
                            input int unsigned max_bytes);
    for (int unsigned i = 0; i < count; i++) begin
      feed_q.push_back(make_msg($urandom_range(NUM_FLOWS - 1), $urandom_range(max_bytes, min_bytes)));
    end
  endtask

  // Descriptors go out ahead of their data, as the demapper sends them.
  int unsigned desc_hold = 0;
  logic        desc_taken = 1'b0;

  always @(negedge clk) begin
    if (rst_n && !regs_ul_clear) begin
      if (dm_pk_desc_valid && desc_taken) begin
        dm_pk_desc_valid <= 1'b0;
      end
      if ((!dm_pk_desc_valid || desc_taken) && feed_q.size() > 0 && !feed_stop) begin
        if (desc_hold > 0) begin
          desc_hold--;
        end else if ($urandom_range(99) < desc_valid_pct) begin
          dm_pk_desc_valid <= 1'b1;
          feed_q[0].desc.deadline = tick + UL_TICK_W'($urandom_range(deadline_ahead_max))
                                    - UL_TICK_W'(2);
          dm_pk_desc <= feed_q[0].desc;
          desc_hold = $urandom_range(desc_lead_max);
        end
      end
    end
  end

  always @(posedge clk) begin
    desc_taken <= 1'b0;
    if (rst_n && !regs_ul_clear && dm_pk_desc_valid && pk_dm_desc_ready) begin
      msg_t msg;
      desc_taken <= 1'b1;
      msg = feed_q.pop_front();
      msg.desc_cycle = cycle;
      data_q.push_back(msg);
    end
  end

  // Data beats of the oldest message whose descriptor is out
  int unsigned data_pos = 0;
  logic        data_taken = 1'b0;

  always @(negedge clk) begin
    if (rst_n && !regs_ul_clear) begin
      if (!dm_pk_data_valid || data_taken) begin
        dm_pk_data_valid <= 1'b0;
        if (data_q.size() > 0 && ($urandom_range(99) < data_valid_pct)
            && ((data_pos != 0) || (cycle >= data_q[0].desc_cycle + data_lag))) begin
          hfh_msg_beat_t beat;
          int unsigned total;
          total = data_q[0].data.size();
          beat = '0;
          beat.nbytes = 6'((total - data_pos > 32) ? 32 : total - data_pos);
          for (int unsigned b = 0; b < beat.nbytes; b++) begin
            beat.data[8*b+:8] = data_q[0].data[data_pos+b];
          end
          // Bytes above nbytes are left dirty to check that the packetizer masks them
          for (int unsigned b = beat.nbytes; b < 32; b++) begin
            beat.data[8*b+:8] = 8'($urandom);
          end
          beat.last = (data_pos + beat.nbytes == total);
          dm_pk_data_valid <= 1'b1;
          dm_pk_data <= beat;
        end
      end
    end
  end

  always @(posedge clk) begin
    data_taken <= 1'b0;
    if (rst_n && !regs_ul_clear && dm_pk_data_valid && pk_dm_data_ready) begin
      data_taken <= 1'b1;
      if (data_pos == 0) begin
        data_q[0].first_cycle = cycle;
      end
      data_pos += dm_pk_data.nbytes;
      if (dm_pk_data.last) begin
        data_q[0].last_cycle = cycle;
        sent_q.push_back(data_q.pop_front());
        data_pos = 0;
      end
    end
  end

  // MAC SIDE
  always @(negedge clk) begin
    mac_hfh_tx_tready <= ($urandom_range(99) < tready_pct);
  end

  byte_q_t frame_bytes;
  logic [UL_TICK_W-1:0] beat_ticks[$];  // tick at the handover of each beat of the frame
  longint  beat_cycles[$];  // cycle of the handover of each beat of the frame

  // SENT events follow the IQ messages in MAC order. Each is matched with the handover of
  // its message's first byte and must follow it within 162 cycles.
  localparam int unsigned SENT_DELAY_MAX = 162;

  longint      first_byte_cycle[$];
  int unsigned first_byte_flow[$];
  longint      sent_event_cycle[$];
  int unsigned sent_event_flow[$];
  longint      judge_delay_max = 0;

  task automatic match_sent_events();
    while (first_byte_cycle.size() > 0 && sent_event_cycle.size() > 0) begin
      longint delay;
      int unsigned want_flow;
      int unsigned seen_flow;
      delay = sent_event_cycle.pop_front() - first_byte_cycle.pop_front();
      want_flow = first_byte_flow.pop_front();
      seen_flow = sent_event_flow.pop_front();
      if (seen_flow != want_flow) begin
        fail($sformatf("SENT event of flow %0d where flow %0d was taken", seen_flow, want_flow));
      end
      if (delay > judge_delay_max) judge_delay_max = delay;
      if (delay < 2 || delay > SENT_DELAY_MAX) begin
        fail($sformatf("SENT event of flow %0d %0d cycles after its first byte", seen_flow, delay));
      end
    end
  endtask

  bit      in_frame = 1'b0;
  longint  frame_start = 0;
  longint  latency_max = 0;  // last data beat in to the first beat of its frame out
  logic    prev_stall = 1'b0;
  logic [AXIS_W-1:0] prev_data;
  logic [AXIS_KEEP_W-1:0] prev_keep;
  logic    prev_last;

  always @(posedge clk) begin
    if (rst_n) begin
      // Held beat must not change
      if (prev_stall && (!hfh_mac_tx_tvalid || hfh_mac_tx_tdata !== prev_data
                         || hfh_mac_tx_tkeep !== prev_keep || hfh_mac_tx_tlast !== prev_last)) begin
        fail("beat changed while tready was low");
      end
      if (in_frame && !hfh_mac_tx_tvalid) begin
        fail("tvalid dropped inside a frame");
      end
      prev_stall <= hfh_mac_tx_tvalid && !mac_hfh_tx_tready;
      prev_data <= hfh_mac_tx_tdata;
      prev_keep <= hfh_mac_tx_tkeep;
      prev_last <= hfh_mac_tx_tlast;
      if (in_frame && pk_regs_idle) begin
        fail("idle inside a frame");
      end
      if (hfh_mac_tx_tvalid && mac_hfh_tx_tready) begin
        int unsigned nbytes;
        nbytes = 0;
        while (nbytes < 32 && hfh_mac_tx_tkeep[nbytes]) begin
          nbytes++;
        end
        if (hfh_mac_tx_tkeep != ((nbytes == 32) ? '1 : ((32'd1 << nbytes) - 1)) || nbytes == 0) begin
          fail($sformatf("tkeep %h not contiguous from bit 0", hfh_mac_tx_tkeep));
        end
        if (!hfh_mac_tx_tlast && nbytes != 32) begin
          fail("partial beat before tlast");
        end
        if (!in_frame) begin
          frame_start = cycle;
        end
        for (int unsigned b = 0; b < nbytes; b++) begin
          frame_bytes.push_back(hfh_mac_tx_tdata[8*b+:8]);
        end
        beat_ticks.push_back(tick);
        beat_cycles.push_back(cycle);
        in_frame = !hfh_mac_tx_tlast;
        if (hfh_mac_tx_tlast) begin
          check_frame();
          frame_bytes.delete();
          beat_ticks.delete();
          beat_cycles.delete();
        end
      end
      if (pk_regs_evt.valid) begin
        if (pk_regs_evt.id != CNT_UL_SENT) begin
          fail($sformatf("event id %0d", pk_regs_evt.id));
        end
        sent_events[pk_regs_evt.flow]++;
        sent_event_cycle.push_back(cycle);
        sent_event_flow.push_back(pk_regs_evt.flow);
        match_sent_events();
      end
      if (pk_regs_deadline_evt.valid) begin
        if (pk_regs_deadline_evt.id != CNT_UL_DEADLINE) begin
          fail($sformatf("deadline event id %0d", pk_regs_deadline_evt.id));
        end
        deadline_events[pk_regs_deadline_evt.flow]++;
      end
      if (pk_regs_global_evt.valid) begin
        int unsigned id;
        id = int'(pk_regs_global_evt.id);
        // CWp_SENT is global counter 32 + 16p
        if ((id < 32) || (id >= 32 + 16 * NUM_PORTS) || (id % 16 != 0)) begin
          fail($sformatf("global event id %0d", id));
        end else begin
          cw_events[(id-32)/16]++;
        end
      end
    end
  end

  // FRAME CHECK
  // Parses the frame from the specification's layout and compares with the messages handed over.
  function automatic int unsigned get16(input int unsigned at);
    return {frame_bytes[at], frame_bytes[at+1]};
  endfunction

  task automatic check_frame();
    int unsigned pos;
    int unsigned data_start;
    int unsigned msgs;
    int unsigned data_field;
    bit more;
    hfh_eth_cfg_t frame_eth;
    hfh_eth_cfg_t append_eth;  // setting of the latest decision to append
    longint frame_first_header;
    longint last_data_cycle;
    frames_seen++;
    if (sent_q.size() == 0) begin
      fail("frame without a message handed over");
      return;
    end
    frame_eth = eth_at(sent_q[0].first_cycle);
    append_eth = frame_eth;
    frame_first_header = sent_q[0].first_cycle;
    pos = 0;
    for (int unsigned b = 0; b < 6; b++) begin
      if (frame_bytes[b] != frame_eth.dest_mac[47-8*b-:8]) begin
        fail($sformatf("destination MAC byte %0d", b));
      end
      if (frame_bytes[6+b] != frame_eth.src_mac[47-8*b-:8]) begin
        fail($sformatf("source MAC byte %0d", b));
      end
    end
    pos = 12;
    if (frame_eth.vlan_enable) begin
      if (get16(12) != 16'h8100 || get16(14) != frame_eth.vlan_tci) begin
        fail($sformatf("VLAN tag %04x %04x", get16(12), get16(14)));
      end
      pos = 16;
      frames_vlan++;
    end
    if (get16(pos) != frame_eth.ethertype) begin
      fail($sformatf("EtherType %04x", get16(pos)));
    end
    pos += 2;
    data_start = pos;
    msgs = 0;
    more = 1'b1;
    while (more) begin
      msg_t want;
      int unsigned c_bit;
      int unsigned payload;
      bit want_c;
      if (sent_q.size() == 0) begin
        fail("frame holds a message that was never handed over");
        return;
      end
      if (pos + 12 > frame_bytes.size()) begin
        fail("frame ends inside a header");
        return;
      end
      want = sent_q.pop_front();
      last_data_cycle = want.last_cycle;
      // Late when the MAC takes the beat with the message's first byte after its deadline
      if (!want.desc.cw) begin
        logic [UL_TICK_W-1:0] late_by;
        iq_seen[want.desc.flow]++;
        first_byte_cycle.push_back(beat_cycles[pos/AXIS_BYTES]);
        first_byte_flow.push_back(want.desc.flow);
        match_sent_events();
        late_by = beat_ticks[pos/AXIS_BYTES] - want.desc.deadline;
        if ((late_by != 0) && !late_by[UL_TICK_W-1]) begin
          deadline_expected[want.desc.flow]++;
          deadline_total++;
        end
      end
      if (frame_start - want.last_cycle > latency_max) begin
        latency_max = frame_start - want.last_cycle;
      end
      msgs++;
      msgs_seen++;
      c_bit = frame_bytes[pos] & 1;
      if (frame_bytes[pos][7:4] != regs_eth_cfg.revision || frame_bytes[pos][3:1] != 0) begin
        fail($sformatf("common header byte 0 %02x", frame_bytes[pos]));
      end
      if (frame_bytes[pos+1] != (want.desc.cw ? regs_eth_cfg.type_cw : regs_eth_cfg.type_iq)) begin
        fail($sformatf("message type %02x", frame_bytes[pos+1]));
      end
      payload = get16(pos + 2);
      if (payload != 8 + want.desc.data_bytes) begin
        fail($sformatf("payload size %0d, expected %0d", payload, 8 + want.desc.data_bytes));
      end
      if (want.desc.cw) begin
        // Port number, t in the format byte (the model's t is in width), 6 for 64 BFs
        if (frame_bytes[pos+4] != 8'(want.desc.port)
            || get16(pos + 5) != want.desc.seq
            || frame_bytes[pos+7] != want.desc.rfn
            || frame_bytes[pos+8] != want.desc.z
            || frame_bytes[pos+9] != want.desc.x
            || frame_bytes[pos+10] != 8'(want.desc.width)
            || frame_bytes[pos+11] != 8'd6) begin
          fail($sformatf("control-word header of port %0d seq %0d: %02x %02x %02x", want.desc.port,
                         want.desc.seq, frame_bytes[pos+4], frame_bytes[pos+10],
                         frame_bytes[pos+11]));
        end
        cw_seen[want.desc.port]++;
      end else if (frame_bytes[pos+4] != {2'b00, want.desc.flow}
          || get16(pos + 5) != want.desc.seq
          || frame_bytes[pos+7] != want.desc.rfn
          || frame_bytes[pos+8] != want.desc.z
          || frame_bytes[pos+9] != want.desc.x
          || frame_bytes[pos+10] != format_byte(want.desc.flow)
          || frame_bytes[pos+11] != {5'b00000, flow_cfg[want.desc.flow].n_log2}) begin
        fail($sformatf("message header of flow %0d seq %0d", want.desc.flow, want.desc.seq));
      end
      if (want.desc.cw && ((c_bit != 0) || (msgs > 1))) begin
        cw_chained_seen++;
      end
      pos += 12;
      for (int unsigned b = 0; b < want.data.size(); b++) begin
        if (pos + b >= frame_bytes.size()) begin
          fail("frame ends inside message data");
          return;
        end
        if (frame_bytes[pos+b] != want.data[b]) begin
          fail($sformatf("flow %0d seq %0d data byte %0d: %02x, expected %02x", want.desc.flow,
                         want.desc.seq, b, frame_bytes[pos+b], want.data[b]));
          break;
        end
      end
      pos += want.data.size();

      // Expected C from the descriptor timing and the frame limits
      want_c = 1'b0;
      if (sent_q.size() > 0 || data_q.size() > 0 || feed_q.size() > 0) begin
        msg_t next;
        int unsigned next_start;
        hfh_eth_cfg_t decision_eth;
        decision_eth = eth_at(want.first_cycle);
        next = (sent_q.size() > 0) ? sent_q[0] : (data_q.size() > 0) ? data_q[0] : feed_q[0];
        next_start = ((pos - data_start) + 3) / 4 * 4;
        want_c = (next.desc_cycle >= 0) && (next.desc_cycle < want.first_cycle)
                 && (next_start + 12 + next.data.size() <= decision_eth.max_data_field)
                 && (msgs < MAX_MSGS_PER_FRAME);
        if (want_c) append_eth = decision_eth;
      end
      if (c_bit != int'(want_c)) begin
        fail($sformatf("flow %0d seq %0d: C %0d, expected %0d (message %0d of the frame)",
                       want.desc.flow, want.desc.seq, c_bit, want_c, msgs));
      end
      if (c_bit != 0) begin
        while ((pos - data_start) % 4 != 0) begin
          if (frame_bytes[pos] != 0) begin
            fail("alignment byte not zero");
          end
          pos++;
        end
        chained_seen++;
      end else begin
        more = 1'b0;
      end
    end
    data_field = pos - data_start;
    if (eth_writes) begin
      foreach (eth_history_from[i]) begin
        if (eth_history_from[i] > frame_first_header && eth_history_from[i] <= last_data_cycle) begin
          frames_mixed++;
          break;
        end
      end
    end
    if (msgs == MAX_MSGS_PER_FRAME) begin
      full_count_seen++;
    end
    if (data_field > append_eth.max_data_field && msgs > 1) begin
      fail($sformatf("data field %0d over the maximum with %0d messages", data_field, msgs));
    end
    if (data_field < MIN_DATA_FIELD) begin
      padded_seen++;
      if (frame_bytes.size() != data_start + MIN_DATA_FIELD) begin
        fail($sformatf("padded frame of %0d bytes, expected %0d", frame_bytes.size(),
                       data_start + MIN_DATA_FIELD));
      end
      for (int unsigned b = pos; b < frame_bytes.size(); b++) begin
        if (frame_bytes[b] != 0) begin
          fail("padding byte not zero");
          break;
        end
      end
    end else if (frame_bytes.size() != pos) begin
      fail($sformatf("frame of %0d bytes, messages end at %0d", frame_bytes.size(), pos));
    end
  endtask

  // SEQUENCING
  task automatic configure(input bit vlan);
    regs_eth_cfg = '0;
    regs_eth_cfg.dest_mac = {$urandom, $urandom};
    regs_eth_cfg.src_mac = {$urandom, $urandom};
    regs_eth_cfg.vlan_enable = vlan;
    regs_eth_cfg.vlan_tci = 16'($urandom);
    regs_eth_cfg.ethertype = 16'hAEFE;
    regs_eth_cfg.revision = 4'($urandom_range(15, 1));
    regs_eth_cfg.type_iq = 8'h80;
    regs_eth_cfg.type_cw = 8'h81;
    regs_eth_cfg.max_data_field = FRAME_LEN_W'(1500);
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      flow_cfg[flow] = '0;
      flow_cfg[flow].enable = 1'b1;
      flow_cfg[flow].port = PORT_W'($urandom);
      flow_cfg[flow].width = WIDTH_W'($urandom_range(20, 8));
      flow_cfg[flow].samples = SAMPLES_W'($urandom_range(40, 1));
      flow_cfg[flow].n_log2 = NLOG_W'($urandom_range(4));
      flow_cfg[flow].compressed = 1'($urandom);
      flow_cfg[flow].mantissa = WIDTH_W'(8 + flow % 9);
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    regs_ul_clear = 1'b0;
    dm_pk_desc_valid = 1'b0;
    dm_pk_desc = '0;
    dm_pk_data_valid = 1'b0;
    dm_pk_data = '0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_drained(input longint limit);
    longint start;
    start = cycle;
    while ((feed_q.size() > 0 || data_q.size() > 0 || sent_q.size() > 0 || !pk_regs_idle)
           && cycle - start < limit) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
    if (feed_q.size() > 0 || data_q.size() > 0 || sent_q.size() > 0) begin
      fail($sformatf("not drained: %0d to feed, %0d in data, %0d not framed", feed_q.size(),
                     data_q.size(), sent_q.size()));
    end
    if (!pk_regs_idle) begin
      fail("not idle after the traffic");
    end
  endtask

  // Resets the DUT in mid-frame and drops what the model had in flight. A descriptor is
  // offered again in the first cycle after the release.
  task automatic reset_midway(input int unsigned hold_cycles);
    @(posedge clk);
    #0.3 rst_n = 1'b0;
    dm_pk_desc_valid = 1'b0;
    dm_pk_data_valid = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    feed_q.delete();
    data_q.delete();
    sent_q.delete();
    frame_bytes.delete();
    beat_ticks.delete();
    beat_cycles.delete();
    first_byte_cycle.delete();
    first_byte_flow.delete();
    sent_event_cycle.delete();
    sent_event_flow.delete();
    in_frame = 1'b0;
    prev_stall = 1'b0;
    data_pos = 0;
    desc_hold = 0;
    // Messages built before the reset never finish, so counting restarts
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      seq_next[flow] = 0;
      sent_events[flow] = 0;
      iq_seen[flow] = 0;
      deadline_expected[flow] = 0;
      deadline_events[flow] = 0;
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      cw_seq_next[port] = 0;
      cw_events[port] = 0;
      cw_seen[port] = 0;
    end
    msgs_seen = 0;
    cw_chained_seen = 0;
    queue_msgs(40, 2, 300);
    #0.5 rst_n = 1'b1;
  endtask

  // DEADLINE BACKLOG
  // Every flow at w = 8, k = 1, N = 1 gives 14-byte messages, so a beat of a jumbo frame
  // carries two first bytes and the tags outrun the MAC.
  task automatic short_flows();
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      flow_cfg[flow].width = WIDTH_W'(8);
      flow_cfg[flow].samples = SAMPLES_W'(1);
      flow_cfg[flow].n_log2 = NLOG_W'(0);
      flow_cfg[flow].compressed = 1'b0;
    end
  endtask

  // Keeps descriptors waiting for the given cycles, flows in turn
  int unsigned next_flow = 0;

  task automatic keep_fed(input int unsigned cycles);
    repeat (cycles) begin
      while (feed_q.size() < 8) begin
        feed_q.push_back(make_msg(next_flow, wire_bytes(next_flow)));
        next_flow = (next_flow + 1) % NUM_FLOWS;
      end
      @(posedge clk);
    end
  endtask

  // Keeps descriptors of random flows and sizes waiting for the given cycles
  task automatic keep_fed_random(input int unsigned cycles, input int unsigned max_bytes);
    repeat (cycles) begin
      while (feed_q.size() < 8) queue_msgs(1, 2, max_bytes);
      @(posedge clk);
    end
  endtask

  // Pulse in the cycle after the tick's given phase
  task automatic pulse_after(input int unsigned phase);
    while (tick_phase != phase) keep_fed(1);
    @(negedge clk);
    tick_pulse = 1'b1;
  endtask

  // LINE ROOM
  // Frames of one message each, so the beats held follow from the frame layout. The flag is
  // checked where the packetizer has settled and, while it drains, in every cycle.
  localparam int unsigned ROOM_BEATS = 32;

  int unsigned room_held = 0;  // beats of the frames handed over
  int unsigned room_popped = 0;  // beats taken by the MAC
  bit          room_drain_check = 1'b0;
  int unsigned room_low_seen = 0;
  int unsigned room_high_seen = 0;

  always @(posedge clk) begin
    if (rst_n && room_drain_check) begin
      if (pk_sch_room !== ((room_held - room_popped + cp_held_beats) < ROOM_BEATS)) begin
        fail($sformatf("line room %b with %0d beats held", pk_sch_room, room_held - room_popped));
      end
      if (hfh_mac_tx_tvalid && mac_hfh_tx_tready) room_popped++;
    end
  end

  function automatic int unsigned frame_beats_of(input int unsigned data_bytes);
    int unsigned field;
    field = HDR_TOTAL_BYTES + data_bytes;
    if (field < MIN_DATA_FIELD) field = MIN_DATA_FIELD;
    return (ETH_HDR_BYTES + field + AXIS_BYTES - 1) / AXIS_BYTES;
  endfunction

  // With the compressor, the beats it can still make count as held
  task automatic test_room(input bit compressor);
    configure(1'b0);
    cw_pct = 0;
    for (int round = 0; round < 8; round++) begin
      tready_pct = 0;
      if (compressor) begin
        cp_held_beats = (round == 7) ? 6'd63 : 6'($urandom_range(round * 4));
      end
      room_held = 0;
      room_popped = 0;
      while (room_held < ROOM_BEATS + 12) begin
        msg_t msg;
        msg = make_msg($urandom_range(NUM_FLOWS - 1), $urandom_range((round % 2) ? 400 : 60, 2));
        room_held += frame_beats_of(msg.desc.data_bytes);
        feed_q.push_back(msg);
        while (feed_q.size() > 0 || data_q.size() > 0) @(posedge clk);
        repeat (20) @(posedge clk);
        if (pk_sch_room !== ((room_held + cp_held_beats) < ROOM_BEATS)) begin
          fail($sformatf("line room %b with %0d beats held and %0d in the compressor", pk_sch_room,
                         room_held, cp_held_beats));
        end
        if (pk_sch_room) room_high_seen++;
        else room_low_seen++;
      end
      @(negedge clk);
      room_drain_check = 1'b1;
      tready_pct = (round % 2) ? 100 : 40;
      wait_drained(50_000);
      room_drain_check = 1'b0;
      if (room_popped != room_held) begin
        fail($sformatf("%0d beats sent, %0d expected", room_popped, room_held));
      end
    end
    $display("line room: %0d settled checks with room, %0d without", room_high_seen,
             room_low_seen);
    if ((room_high_seen == 0) || (room_low_seen == 0)) fail("line room never changed");
  endtask

  // TESTS
  initial begin
    int unsigned messages_total;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "basic";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      sent_events[flow] = 0;
      iq_seen[flow] = 0;
      seq_next[flow] = 0;
      deadline_expected[flow] = 0;
      deadline_events[flow] = 0;
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      cw_seq_next[port] = 0;
      cw_events[port] = 0;
      cw_seen[port] = 0;
    end
    configure(1'b0);
    reset_dut();

    case (test_name)
      "basic": begin
        desc_lead_max = 4;
        queue_msgs(200, 2, 300);
        wait_drained(100_000);
      end
      "vlan": begin
        configure(1'b1);
        tready_pct = 70;
        desc_lead_max = 6;
        queue_msgs(200, 2, 200);
        wait_drained(100_000);
      end
      "chain": begin
        // Descriptors well ahead of the data, so frames fill to their limits
        regs_eth_cfg.max_data_field = FRAME_LEN_W'($urandom_range(1500, 400));
        data_valid_pct = 50;
        tready_pct = 60;
        queue_msgs(400, 2, 120);
        wait_drained(200_000);
        if (chained_seen == 0) begin
          fail("no chain built");
        end
      end
      "count": begin
        // Tiny messages in jumbo frames reach the 64-message limit first
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(9000);
        data_valid_pct = 30;
        queue_msgs(400, 2, 8);
        wait_drained(200_000);
        if (full_count_seen == 0) begin
          fail("no frame reached 64 messages");
        end
      end
      "length": begin
        // A small maximum, some messages longer than it go alone
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(200);
        data_valid_pct = 40;
        tready_pct = 50;
        queue_msgs(150, 20, 260);
        wait_drained(200_000);
      end
      "jumbo": begin
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(9000);
        configure(1'b1);
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(9000);
        data_valid_pct = 80;
        tready_pct = 40;
        queue_msgs(80, 500, 3000);
        wait_drained(300_000);
      end
      "padding": begin
        // Descriptors arrive only after the data of the one before, so every frame is single
        desc_lead_max = 0;
        desc_valid_pct = 100;
        data_valid_pct = 100;
        tready_pct = 80;
        for (int unsigned i = 0; i < 100; i++) begin
          queue_msgs(1, 2, 40);
          wait_drained(10_000);
        end
        if (padded_seen == 0) begin
          fail("no padded frame");
        end
      end
      "clear": begin
        // Uplink reset: intake stops, the frame in flight finishes, idle, then clear
        for (int round = 0; round < 6; round++) begin
          data_valid_pct = 70;
          tready_pct = 60;
          queue_msgs(60, 2, 300);
          repeat ($urandom_range(400, 50)) @(posedge clk);
          feed_stop = 1'b1;
          while (data_q.size() > 0 || !pk_regs_idle) begin
            @(posedge clk);
          end
          @(negedge clk);
          regs_ul_clear = 1'b1;
          repeat ($urandom_range(4, 1)) @(negedge clk);
          regs_ul_clear = 1'b0;
          // Sequence numbers restart after an uplink reset
          for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
            seq_next[flow] = 0;
          end
          for (int unsigned port = 0; port < NUM_PORTS; port++) begin
            cw_seq_next[port] = 0;
          end
          feed_q.delete();
          dm_pk_desc_valid = 1'b0;
          feed_stop = 1'b0;
          if (sent_q.size() > 0) begin
            fail($sformatf("%0d messages lost at the clear", sent_q.size()));
            sent_q.delete();
          end
        end
        queue_msgs(60, 2, 300);
        wait_drained(100_000);
      end
      "latency": begin
        // 64 messages of 192 bytes as from one aligned burst, MAC always ready
        desc_lead_max = 0;
        queue_msgs(64, 192, 192);
        wait_drained(20_000);
      end
      "compressed": begin
        // Compressed and plain flows whose uncompressed messages would not chain in the
        // maximum, while their compressed ones chain in pairs
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(250);
        for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
          flow_cfg[flow].width = WIDTH_W'(16);
          flow_cfg[flow].samples = SAMPLES_W'(12);
          flow_cfg[flow].n_log2 = NLOG_W'(2);
          flow_cfg[flow].compressed = 1'(flow % 4 != 0);
          flow_cfg[flow].mantissa = WIDTH_W'(9);
        end
        // Odd sample counts leave a short last block
        flow_cfg[1].samples = SAMPLES_W'(7);
        flow_cfg[1].mantissa = WIDTH_W'(16);
        flow_cfg[2].samples = SAMPLES_W'(1);
        flow_cfg[2].n_log2 = NLOG_W'(0);
        flow_cfg[2].mantissa = WIDTH_W'(8);
        if (wire_bytes(3) != 112 || wire_bytes(4) != 192 || wire_bytes(1) != 115
            || wire_bytes(2) != 3) begin
          fail($sformatf("compressed sizes %0d %0d %0d %0d", wire_bytes(3), wire_bytes(4),
                         wire_bytes(1), wire_bytes(2)));
        end
        desc_lead_max = 4;
        data_valid_pct = 60;
        tready_pct = 70;
        for (int unsigned i = 0; i < 300; i++) begin
          int unsigned flow;
          flow = $urandom_range(NUM_FLOWS - 1);
          feed_q.push_back(make_msg(flow, wire_bytes(flow)));
        end
        wait_drained(200_000);
        if (chained_seen == 0) begin
          fail("no chain of compressed messages");
        end
      end
      "backlog": begin
        // With tready low, whole frames of 45 beats wait up to the FIFO's 288 beats,
        // padded single-message frames up to 32 frames, and the largest frame whole
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(1500);
        tready_pct = 0;
        queue_msgs(20, 1400, 1400);
        repeat (3000) @(posedge clk);
        if (sent_q.size() < 6) begin
          fail($sformatf("%0d frames of 45 beats waiting, expected 6", sent_q.size()));
        end
        tready_pct = 100;
        wait_drained(50_000);
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(MIN_DATA_FIELD);
        tready_pct = 0;
        queue_msgs(60, 30, 30);
        repeat (3000) @(posedge clk);
        if (sent_q.size() < 32) begin
          fail($sformatf("%0d frames of 2 beats waiting, expected 32", sent_q.size()));
        end
        tready_pct = 100;
        wait_drained(50_000);

        // The largest frame, a full data field behind a VLAN tag, is 282 beats
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(9000);
        regs_eth_cfg.vlan_enable = 1'b1;
        tready_pct = 0;
        queue_msgs(3, 8988, 8988);
        repeat (3000) @(posedge clk);
        if (sent_q.size() < 1) begin
          fail("no frame of 282 beats waiting");
        end
        tready_pct = 100;
        wait_drained(50_000);
      end
      "reset": begin
        data_valid_pct = 70;
        tready_pct = 60;
        for (int round = 0; round < 5; round++) begin
          queue_msgs(60, 2, 300);
          repeat ($urandom_range(300, 20)) @(posedge clk);
          reset_midway($urandom_range(4, 1));
        end
        wait_drained(100_000);
      end
      "cw_chain": begin
        // The largest control-word message, 12 + 63 x 16 bytes, among IQ messages under the
        // default maximum, with descriptors well ahead of the data
        cw_pct = 0;
        data_valid_pct = 70;
        tready_pct = 70;
        for (int unsigned i = 0; i < 200; i++) begin
          if ($urandom_range(3) == 0) begin
            feed_q.push_back(make_cw_msg($urandom_range(NUM_PORTS - 1), 16, 63));
          end else begin
            queue_msgs(1, 20, 480);
          end
        end
        wait_drained(300_000);
        if (cw_chained_seen == 0) begin
          fail("no control-word message concatenated");
        end
      end
      "cw_join": begin
        // A short IQ message whose data comes some cycles after its descriptor, and a
        // control-word descriptor one to three cycles behind, as the scheduler's pick of a
        // control word behind an IQ pick delivers them. Every pair must share a frame.
        cw_pct = 0;
        data_lag = 8;
        desc_lead_max = 3;
        tready_pct = 60;
        for (int unsigned i = 0; i < 100; i++) begin
          queue_msgs(1, 2, 40);
          feed_q.push_back(make_cw_msg($urandom_range(NUM_PORTS - 1), random_tcw_bytes(),
                                       $urandom_range(63, 1)));
          wait_drained(20_000);
        end
        if (cw_chained_seen != 100) begin
          fail($sformatf("%0d of 100 control-word messages joined the IQ message's frame",
                         cw_chained_seen));
        end
      end
      "cw_limits": begin
        // Control-word messages of every size in jumbo frames up to the 64-message limit
        // and in frames whose maximum leaves room for exactly one largest message
        cw_pct = 0;
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(9000);
        data_valid_pct = 30;
        for (int unsigned i = 0; i < 400; i++) begin
          if ($urandom_range(1) == 0) begin
            feed_q.push_back(make_cw_msg($urandom_range(NUM_PORTS - 1), random_tcw_bytes(),
                                         $urandom_range(3, 1)));
          end else begin
            queue_msgs(1, 2, 8);
          end
        end
        wait_drained(200_000);
        if (full_count_seen == 0) begin
          fail("no frame reached 64 messages");
        end
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(1020);
        data_valid_pct = 50;
        for (int unsigned i = 0; i < 60; i++) begin
          if ($urandom_range(1) == 0) begin
            feed_q.push_back(make_cw_msg($urandom_range(NUM_PORTS - 1), 16, 63));
          end else begin
            queue_msgs(1, 2, 40);
          end
        end
        wait_drained(200_000);
      end
      "deadline": begin
        // Short messages, two first bytes in many beats, the MAC stalling for ticks at a time
        cw_pct = 5;
        deadline_ahead_max = 3;
        for (int round = 0; round < 6; round++) begin
          tready_pct = (round % 2) ? 100 : 0;
          queue_msgs(120, 2, 8);
          repeat ((round % 2) ? 400 : 300) @(posedge clk);
          tready_pct = 60;
        end
        wait_drained(200_000);
        if (deadline_total == 0) fail("no message was late at the MAC");
      end
      "deadline_backlog": begin
        // The MAC stalls for 2 to 4 BFs and then takes a beat in every cycle for 4 to 10 BFs,
        // again and again, with a counter read in every fifth cycle, so tags wait longer than a
        // BF for their judgement
        short_flows();
        cw_pct = 0;
        read_gap = 5;
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(9000);
        deadline_ahead_max = 8;
        for (int round = 0; round < 16; round++) begin
          tready_pct = 0;
          keep_fed(BF_CYCLES * $urandom_range(4, 2));
          tready_pct = 100;
          keep_fed(BF_CYCLES * $urandom_range(10, 4));
        end
        wait_drained(200_000);
        if (deadline_total == 0) fail("no message was late at the MAC");
      end
      "deadline_jitter": begin
        // Stalls of 60 to 140 cycles between bursts of 150 to 600 cycles, with and without
        // counter reads, then a MAC that takes a beat in 15% of cycles, with control-word
        // messages among the short IQ messages
        short_flows();
        cw_pct = 3;
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(9000);
        deadline_ahead_max = 8;
        for (int round = 0; round < 150; round++) begin
          read_gap = $urandom_range(1) ? 5 : 0;
          tready_pct = 0;
          keep_fed($urandom_range(140, 60));
          tready_pct = 100;
          keep_fed($urandom_range(600, 150));
        end
        read_gap = 5;
        tready_pct = 15;
        keep_fed(BF_CYCLES * 30);
        for (int round = 0; round < 10; round++) begin
          tready_pct = 0;
          keep_fed($urandom_range(140, 60));
          tready_pct = 15;
          keep_fed($urandom_range(300, 100));
        end
        tready_pct = 100;
        wait_drained(200_000);
        if (deadline_total == 0) fail("no message was late at the MAC");
      end
      "deadline_resync": begin
        // Backlogs as in deadline_backlog, with a pair of resynchronizing pulses 2 to 8 cycles
        // apart just after a BF start in every drain, so up to four tick changes follow a
        // beat whose tag is still waiting
        short_flows();
        cw_pct = 0;
        read_gap = 5;
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(9000);
        deadline_ahead_max = 8;
        for (int round = 0; round < 60; round++) begin
          tready_pct = 0;
          keep_fed(BF_CYCLES * $urandom_range(4, 2));
          tready_pct = 100;
          keep_fed($urandom_range(60, 1));
          pulse_after($urandom_range(3, 0));
          keep_fed($urandom_range(8, 2));
          @(negedge clk);
          tick_pulse = 1'b1;
          keep_fed(BF_CYCLES * $urandom_range(6, 3));
        end
        wait_drained(200_000);
        $display("%0d pulses", tick_pulses);
        if (deadline_total == 0) fail("no message was late at the MAC");
      end
      "eth_write": begin
        // Messages of 2 to 80 bytes in frames up to 9,000 bytes, the MAC stalling for 60 to 300
        // cycles between bursts, with VLAN_ENABLE toggled under a new TCI and MAX_DATA_FIELD
        // set to 100, 300, 1,500 or 9,000 every 5 to 150 cycles, so writes land in frames
        // under construction and in frames waiting whole for tready
        bit writes_done;
        int unsigned sizes[4] = '{100, 300, 1500, 9000};
        cw_pct = 5;
        read_gap = 5;
        deadline_ahead_max = 8;
        regs_eth_cfg.max_data_field = FRAME_LEN_W'(9000);
        eth_history.push_back(regs_eth_cfg);
        eth_history_from.push_back(0);
        eth_writes = 1'b1;
        writes_done = 1'b0;
        fork
          begin
            while (!writes_done) begin
              hfh_eth_cfg_t value;
              value = regs_eth_cfg;
              repeat ($urandom_range(150, 5)) @(posedge clk);
              if ($urandom_range(3) == 0) begin
                value.max_data_field = FRAME_LEN_W'(sizes[$urandom_range(3)]);
              end else begin
                value.vlan_enable = !value.vlan_enable;
                value.vlan_tci = 16'($urandom);
              end
              eth_write(value);
            end
          end
          begin
            for (int round = 0; round < 60; round++) begin
              tready_pct = 0;
              keep_fed_random($urandom_range(300, 60), 80);
              tready_pct = (round % 3 == 0) ? 50 : 100;
              keep_fed_random($urandom_range(600, 100), 80);
            end
            writes_done = 1'b1;
          end
        join
        tready_pct = 100;
        wait_drained(200_000);
        $display("%0d writes, %0d frames with a tag, %0d frames with a write while they were built",
                 eth_write_count, frames_vlan, frames_mixed);
        if (frames_mixed == 0) fail("no write during a frame");
        if (deadline_total == 0) fail("no message was late at the MAC");
      end
      "room": test_room(1'b0);
      "room_compressor": test_room(1'b1);
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    repeat (200) @(posedge clk);
    messages_total = 0;
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      messages_total += sent_events[flow];
      if (sent_events[flow] != iq_seen[flow]) begin
        fail($sformatf("flow %0d: %0d sent events for %0d messages", flow, sent_events[flow],
                       iq_seen[flow]));
      end
      if (deadline_events[flow] != deadline_expected[flow]) begin
        fail($sformatf("flow %0d: %0d deadline events, expected %0d", flow,
                       deadline_events[flow], deadline_expected[flow]));
      end
    end
    $display("%0d messages late at the MAC, SENT at most %0d cycles after the first byte",
             deadline_total, judge_delay_max);
    if (first_byte_cycle.size() != 0 || sent_event_cycle.size() != 0) begin
      fail($sformatf("%0d messages without a SENT event, %0d SENT events without a message",
                     first_byte_cycle.size(), sent_event_cycle.size()));
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      messages_total += cw_events[port];
      if (cw_events[port] != cw_seen[port]) begin
        fail($sformatf("port %0d: %0d control-word sent events for %0d messages", port,
                       cw_events[port], cw_seen[port]));
      end
    end
    $display("%0d control-word messages, %0d of them concatenated", cw_seen[0] + cw_seen[1]
             + cw_seen[2] + cw_seen[3], cw_chained_seen);
    if (messages_total != msgs_seen) begin
      fail($sformatf("%0d sent events for %0d messages", messages_total, msgs_seen));
    end
    $display("%0d frames, %0d messages, %0d chained, %0d padded, %0d full", frames_seen, msgs_seen,
             chained_seen, padded_seen, full_count_seen);
    $display("latency from a message's last data beat to its frame's first beat: at most %0d cycles",
             latency_max);
    if (msgs_seen == 0) begin
      fail("no message checked");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
