// RENUMBERING WITH STORED CONTROL WORDS
// Port 0 holds committed control-word messages for the quarters ahead when
// its TX_OFFSET is rewritten. The renumbering empties them, and each one
// must count CW0_LOST as a stored IQ message would count LOST. The quarter
// under way may count or not. No quarter begins around the write on either
// numbering, so nothing else can move the counter.
class cw_renumber_lost_test extends cw_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    check_iq = 1'b0;
  endfunction

  virtual task body();
    longint current_quarter;
    int unsigned ahead;
    bit under_way;
    bit [31:0] lost_before;
    bit [31:0] lost_after;
    longint written;
    int unsigned new_offset;

    setup_eth();
    env.cfg.port[0].tx_offset = TX_OFFSET_W'(30 * BF_CYCLES);
    setup_cw_port(0, 2, random_ns(50), 4'hF);
    setup_cw_port(1, 5, random_ns(50), 4'b0110);
    start_timing();
    supply_quarters(6);

    // Committed messages ahead of the quarter being sent
    wait_quarter_phase(30);
    check_dl_counters();
    dl_ended = 1'b1;
    current_quarter = cw_dl.port_bf_at(0, now()) / CW_MSG_BFS;
    ahead = 0;
    foreach (cw_dl.slot_sure[0][q]) if (q > current_quarter) ahead++;
    under_way = cw_dl.slot_sure[0].exists(current_quarter);
    if (ahead == 0) hfh_log::error("no control-word message stored ahead of the renumbering");

    // The old numbering is no longer followed by the word checks
    cw_monitors[0].check_from = 64'h7fff_ffff_ffff_ffff;
    read_cw_counter(0, CW_CNT_LOST, lost_before);

    // 20 BFs and 40 cycles later, so the port is 10 BFs into the quarter again
    new_offset = 30 * BF_CYCLES + 20 * BF_CYCLES + 40;
    written = now();
    env.regs.write(HFH_TX_OFFSET(0), new_offset);
    env.cfg.port[0].tx_offset = TX_OFFSET_W'(new_offset);
    env.wait_cycles(400);
    read_cw_counter(0, CW_CNT_LOST, lost_after);
    hfh_log::info($sformatf("renumbering in cycle %0d: %0d messages stored ahead, quarter under way %s, CW0_LOST %0d to %0d",
                            written, ahead, under_way ? "stored" : "empty", lost_before, lost_after));
    if (lost_after - lost_before < ahead || lost_after - lost_before > ahead + under_way)
      hfh_log::error($sformatf("CW0_LOST rose by %0d at the renumbering, expected %0d%s", lost_after -
                               lost_before, ahead, under_way ? " or one more" : ""));
    run_bfs(8);
  endtask
endclass

// RECEIVE RATE
// The MAC receive model sends at 50 Gb/s and measures how many bytes wait
// for hfh_mac_rx_tready. Each case prints one RX_BACKLOG line. Every case
// but the short messages must stay within 4 KB.
typedef enum {
  RX_SHORT_MESSAGES,  // 62 messages of 24 bytes per 1,500-octet frame
  RX_CW_BURST,        // control-word messages of four ports at Tcw = 128
  RX_CW_OPTION1,      // control-word messages of four option-1 ports, IQ behind them
  RX_FULL_LOAD        // 64 flows at 96 units with the tunnel on every port
} rx_rate_case_e;

class rx_rate_test extends cw_base_test;
  rx_rate_case_e   rate_case;
  hfh_mac_rx_wire  line;
  int              backlog_limit = -1;  // bytes, -1 leaves the backlog unchecked
  int unsigned     next_map;
  bit              flow_on[NUM_FLOWS];
  int unsigned     flow_seq[NUM_FLOWS];
  int unsigned     flow_sent[NUM_FLOWS];
  int unsigned     iq_frames;
  int unsigned     cw_frames;
  bit              cw_started;
  int unsigned     lead_bfs;  // IQ messages leave this many BFs ahead of their first BF
  int unsigned     burst_bfs = 40;  // one burst of IQ frames every so many BFs
  longint          next_group = -1;  // next IQ group of the option-1 case

  function new(hfh_env env, string name, rx_rate_case_e rate_case);
    super.new(env, name);
    this.rate_case = rate_case;
    check_iq = 1'b0;

    // Bursts leave room for the backpressure, so no message is late
    lead_bfs = rate_case == RX_SHORT_MESSAGES ? 60 : 24;
    void'($value$plusargs("RX_LEAD=%d", lead_bfs));
    line = new(env.vif);
    line.cw_model = cw_dl;

    // The line model takes the receive stream over from the tunnel driver
    foreach (env.components[i])
      if (env.components[i] == cw_driver) begin
        env.components.delete(i);
        break;
      end
    env.add(line);
    foreach (cw_monitors[p]) cw_monitors[p].iq_zero = 1'b0;
    if (rate_case != RX_SHORT_MESSAGES) backlog_limit = 4096;
  endfunction

  // DOWNLINK FLOWS
  task automatic setup_dl_flow(int unsigned flow, int unsigned port, int unsigned width,
                               int unsigned samples, int unsigned n_log2);
    hfh_dl_flow_cfg_t value;
    int unsigned n;
    int unsigned data_bytes;
    int unsigned ring_bytes;
    n = 1 << n_log2;
    data_bytes = (2 * width * samples * n + 7) / 8;
    value = '0;
    value.enable = 1'b1;
    value.port = PORT_W'(port);
    value.width = WIDTH_W'(width);
    value.samples = SAMPLES_W'(samples);
    value.n_log2 = NLOG_W'(n_log2);
    value.slot_bytes = MSG_BYTE_W'(data_bytes > 4 * n ? data_bytes : 4 * n);
    ring_bytes = (256 / n) * int'(value.slot_bytes);
    value.map_base = MAP_W'(next_map);
    value.map_size = MAP_W'((ring_bytes + 255) / 256);
    next_map += (ring_bytes + 255) / 256;
    if (next_map > MAP_ENTRIES) hfh_log::error("more page map entries than exist");
    env.cfg.dl_flow[flow] = value;
    env.regs.write(HFH_DL_FLOW(flow), dl_format(value, 1'b0));
    env.regs.write(HFH_DL_SLOT(flow), 32'(value.slot_bytes) << HFH_DL_SLOT_BYTES_SHIFT);
    env.regs.write(HFH_DL_MAP(flow), (32'(value.map_base) << HFH_DL_MAP_BASE_SHIFT) |
                                     (32'(value.map_size) << HFH_DL_MAP_SIZE_SHIFT));
    env.regs.write(HFH_DL_SEQ(flow), 0);
    env.regs.write(HFH_DL_FLOW(flow), dl_format(value, 1'b1));
    env.cfg.dl_table[1].add(port, flow);
    env.cfg.dl_table[1].packed_port[port] = 1'b1;
    flow_on[flow] = 1'b1;
  endtask

  static function bit [31:0] dl_format(hfh_dl_flow_cfg_t value, bit enable);
    return (32'(enable) << HFH_FLOW_ENABLE_SHIFT) | (32'(value.port) << HFH_FLOW_PORT_SHIFT) |
           (32'(value.width) << HFH_FLOW_WIDTH_SHIFT) |
           (32'(value.n_log2) << HFH_FLOW_N_LOG2_SHIFT) |
           (32'(value.samples) << HFH_FLOW_SAMPLES_SHIFT);
  endfunction

  // Copy B of the downlink table, switched in before local time locks
  task automatic dl_table_initial();
    bit [31:0] status;
    env.regs.write_table(1'b1, 1);
    env.regs.write(HFH_CTRL, env.regs.ctrl | HFH_CTRL_DL_SWITCH_MASK);
    env.regs.poll(HFH_TABLE_STATUS, HFH_TABLE_STATUS_DL_BUSY_MASK |
                  HFH_TABLE_STATUS_DL_PORT_PENDING_MASK, 0, "downlink table switch");
    env.regs.read(HFH_TABLE_STATUS, status);
    if ((status & HFH_TABLE_STATUS_DL_REFUSED_MASK) != 0 ||
        (status & HFH_TABLE_STATUS_DL_COPY_MASK) == 0)
      hfh_log::error($sformatf("downlink table not taken, TABLE_STATUS 0x%08x", status));
  endtask

  // MESSAGES AND FRAMES
  function void append_iq(ref byte unsigned field[$], input int unsigned flow, longint abs_bf,
                          bit more);
    hfh_dl_flow_cfg_t value;
    int unsigned bits;
    int unsigned size;
    value = env.cfg.dl_flow[flow];
    bits = 2 * int'(value.width) * int'(value.samples) * (1 << value.n_log2);
    size = 8 + (bits + 7) / 8;
    while (field.size() % 4 != 0) field.push_back(8'h00);
    field.push_back({env.cfg.eth.revision, 3'b000, more});
    field.push_back(env.cfg.eth.type_iq);
    field.push_back(8'(size >> 8));
    field.push_back(8'(size));
    field.push_back(8'(flow));
    field.push_back(8'(flow_seq[flow] >> 8));
    field.push_back(8'(flow_seq[flow]));
    field.push_back(8'((abs_bf / CW_BF_PER_RF) % 4096));
    field.push_back(8'((abs_bf % CW_BF_PER_RF) / 256));
    field.push_back(8'(abs_bf % 256));
    field.push_back({3'b000, 5'(value.width)});
    field.push_back(8'(value.n_log2));
    for (int unsigned i = 0; i < (bits + 7) / 8; i++) begin
      byte unsigned data;
      data = 8'(env.rng.next());
      if (8 * i + 8 > bits) data &= 8'((1 << (bits - 8 * i)) - 1);
      field.push_back(data);
    end
    flow_seq[flow] = (flow_seq[flow] + 1) & 'hffff;
    flow_sent[flow]++;
  endfunction

  function hfh_wire_frame eth_frame(byte unsigned field[$]);
    hfh_wire_frame frame;
    frame = new();
    for (int i = 5; i >= 0; i--) frame.bytes.push_back(env.cfg.eth.local_mac[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.bytes.push_back(env.cfg.eth.src_mac[8*i+:8]);
    frame.bytes.push_back(env.cfg.eth.ethertype[15:8]);
    frame.bytes.push_back(env.cfg.eth.ethertype[7:0]);
    while (field.size() < MIN_DATA_FIELD) field.push_back(8'h00);
    foreach (field[i]) frame.bytes.push_back(field[i]);
    frame.due_cycle = now();
    return frame;
  endfunction

  // Frames of the given flows for one target group, at most per_frame messages each
  function void send_group(int unsigned flows[$], longint abs_bf, int unsigned per_frame);
    byte unsigned field[$];
    int unsigned count;
    count = 0;
    foreach (flows[i]) begin
      append_iq(field, flows[i], abs_bf, count + 1 < per_frame && i + 1 < flows.size());
      count++;
      if (count == per_frame || i + 1 == flows.size()) begin
        line.push(eth_frame(field));
        iq_frames++;
        field.delete();
        count = 0;
      end
    end
  endfunction

  // One control-word message per frame for the quarter q of every active port
  function void send_quarter(longint q);
    foreach (cw_cfg.ns[p]) begin
      hfh_cw_dl_frame frame;
      hfh_wire_frame carrier;
      if (!cw_cfg.active(p) || !cw_cfg.xs[p][int'(q % 4)]) continue;
      frame = cw_dl.new_frame(now());
      frame.messages.push_back(message_for(p, q * CW_MSG_BFS));
      frame.build();
      carrier = new();
      carrier.bytes = frame.bytes;
      carrier.due_cycle = now();
      carrier.cw = frame;
      line.push(carrier);
      cw_frames++;
    end
  endfunction

  // Two cycles into the next BF of port 0
  task automatic wait_next_bf();
    longint bf;
    bf = cw_dl.port_bf_at(0, now());
    while (cw_dl.port_bf_at(0, now()) == bf || now() - cw_dl.port_start(0, cw_dl.port_bf_at(0, now())) < 2)
      env.wait_cycles(1);
  endtask

  // SETUP
  task automatic configure();
    int unsigned flow;
    setup_eth();
    case (rate_case)
      RX_SHORT_MESSAGES: begin
        for (int unsigned port = 0; port < NUM_PORTS; port++) setup_port(port, 7);
        for (flow = 0; flow < 62; flow++) setup_dl_flow(flow, flow * NUM_PORTS / 62, 12, 4, 0);
      end
      RX_CW_BURST: begin
        for (int unsigned port = 0; port < NUM_PORTS; port++)
          setup_cw_port(port, 8, {63'h7fff_ffff_ffff_ffff, 1'b0}, 4'hF);
      end
      RX_CW_OPTION1: begin
        // One-byte words of every free subchannel, and one flow filling each port
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          setup_cw_port(port, 1, {63'h7fff_ffff_ffff_ffff, 1'b0}, 4'hF);
          setup_dl_flow(port, port, 15, 4, 4);
        end
      end
      default: begin
        bit [63:0] ns;
        ns = 0;
        for (int unsigned i = 1; i <= 24; i++) ns[i] = 1'b1;
        for (int unsigned port = 0; port < NUM_PORTS; port++) setup_cw_port(port, 9, ns, 4'hF);
        for (flow = 0; flow < NUM_FLOWS; flow++) setup_dl_flow(flow, flow / 16, 15, 6, 3);
      end
    endcase
    if (rate_case != RX_CW_BURST) dl_table_initial();
  endtask

  virtual task body();
    int unsigned enabled[$];
    int unsigned bfs;
    configure();
    foreach (flow_on[f]) if (flow_on[f]) enabled.push_back(f);
    start_timing();
    while (!env.timing.locked) env.wait_cycles(1);
    env.wait_cycles(3 * BF_CYCLES);
    bfs = rate_case == RX_SHORT_MESSAGES ? 3 * burst_bfs : 6 * CW_MSG_BFS;

    for (int unsigned i = 0; i < bfs; i++) begin
      longint bf;
      wait_next_bf();
      bf = cw_dl.port_bf_at(0, now());
      case (rate_case)
        RX_SHORT_MESSAGES:
          if (bf % burst_bfs == 0)
            for (longint a = bf + lead_bfs; a < bf + lead_bfs + 20; a++) send_group(enabled, a, 62);
        default: begin
          if (rate_case == RX_FULL_LOAD && bf % 8 == 0) send_group(enabled, bf + lead_bfs, 7);
          if (bf % CW_MSG_BFS == 16) begin
            bit first;
            first = !cw_started;
            if (first)
              for (int unsigned q = 1; q < 3; q++) send_quarter(bf / CW_MSG_BFS + q);
            send_quarter(bf / CW_MSG_BFS + 3);
            cw_started = 1'b1;

            // IQ right behind one quarter's four messages, up to 136 BFs
            // ahead, one frame per group of 16 BFs
            if (rate_case == RX_CW_OPTION1 && !first) begin
              if (next_group < 0) next_group = ((bf + lead_bfs + 15) / 16) * 16;
              while (next_group + 16 <= bf + 136) begin
                send_group(enabled, next_group, enabled.size());
                next_group += 16;
              end
            end
          end
        end
      endcase
    end
    while (!line.idle()) env.wait_cycles(1);
    run_bfs(5 * CW_MSG_BFS / 4);
  endtask

  virtual task final_checks();
    bit [31:0] value;
    int unsigned names[$] = '{HFH_GCNT_RX_BAD_FRAME, HFH_GCNT_RX_FILTERED, HFH_GCNT_RX_OVERSIZE,
                              HFH_GCNT_RX_RUNT, HFH_GCNT_RX_CHAIN_OVERRUN,
                              HFH_GCNT_RX_EXCESS_MSG, HFH_GCNT_RX_REVISION,
                              HFH_GCNT_POOL_EXHAUSTED, HFH_GCNT_RX_FIFO_OVERFLOW};
    string label;
    case (rate_case)
      RX_SHORT_MESSAGES: label = "short_messages_1500";
      RX_CW_BURST: label = "cw_tcw128";
      RX_CW_OPTION1: label = "cw_option1";
      default: label = "full_load_tunnel";
    endcase
    $display("RX_BACKLOG %s %0d", label, line.backlog_max);
    hfh_log::metric($sformatf("rx_backlog_%s", label), $sformatf("%0d", line.backlog_max));
    hfh_log::info($sformatf("%0d IQ frames and %0d control-word frames, line busy %0d of %0d cycles",
                            iq_frames, cw_frames, line.wire_busy_cycles, env.cycle));
    if (backlog_limit >= 0 && line.backlog_max > backlog_limit)
      hfh_log::error($sformatf("receive backlog of %0d bytes over the %0d-byte limit",
                               line.backlog_max, backlog_limit));

    // Every IQ message accepted and nothing else counted
    foreach (flow_on[f]) begin
      if (!flow_on[f]) continue;
      env.regs.read_flow_counter(f, HFH_CNT_DL_ACCEPTED, value);
      if (value != flow_sent[f])
        hfh_log::error($sformatf("flow %0d ACCEPTED %0d of %0d messages sent", f, value,
                                 flow_sent[f]));
      for (int unsigned n = HFH_CNT_DL_LATE; n <= HFH_CNT_DL_FORMAT; n++) begin
        env.regs.read_flow_counter(f, n, value);
        if (value != 0) hfh_log::error($sformatf("flow %0d counter %0d is %0d", f, n, value));
      end
    end
    foreach (names[i]) begin
      env.regs.read_global_counter(names[i], value);
      if (value != 0)
        hfh_log::error($sformatf("global counter %0d is %0d after legal traffic", names[i],
                                 value));
    end
    super.final_checks();
  endtask
endclass

// SEQUENCE WINDOW, BAD FRAMES AND A RENUMBERING
// Port 0 (option 2, window 4) and port 1 (option 8, window 2) carry the
// tunnel both ways beside two IQ flows each. Control-word messages go first
// in frames with tuser set on tlast and again in good frames, then port 0
// gets four messages in a row outside its window, with a bad frame and a
// message that is also early among them, and the fourth restarts the window.
// Last, port 0's TX_OFFSET is rewritten while its tunnel runs.
class cw_window_renumber_test extends cw_base_test;
  int unsigned bad_frames;

  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  function void send_frame(hfh_cw_dl_message list[$], longint due, bit bad = 1'b0);
    hfh_cw_dl_frame frame;
    frame = cw_dl.new_frame(due);
    frame.bad = bad;
    foreach (list[i]) frame.messages.push_back(list[i]);
    cw_driver.push(frame);
    if (bad) bad_frames++;
  endfunction

  // Port 1's message three quarters ahead, when its quarter is selected
  function void add_port1(ref hfh_cw_dl_message batch[$]);
    longint a;
    a = cw_dl.quarter_ahead(1, now(), 3);
    if (cw_cfg.xs[1][(a % 256) / 64]) batch.push_back(message_for(1, a));
  endfunction

  virtual task body();
    int unsigned next_flow;
    int jump;
    longint a;
    longint offset;
    hfh_cw_dl_message message;
    hfh_cw_dl_message batch[$];
    hfh_cw_dl_message again[$];

    cw_driver.open_capture("cw_dl.pcap", "cw_dl.jsonl");
    check_dl_capture = 1'b1;
    setup_eth();
    env.cfg.port[0].tx_offset = TX_OFFSET_W'(30 * BF_CYCLES);
    env.cfg.port[1].tx_offset = TX_OFFSET_W'(11 * BF_CYCLES + 17);
    setup_cw_port(0, 2, random_ns(50), 4'hF, 1'b1, 4);
    setup_cw_port(1, 8, random_ns(30), 4'b1011, 1'b1, 2);
    setup_random_flows(0, 0, 2, 2, next_flow);
    setup_random_flows(1, 16, 2, 2, next_flow);
    setup_table('0);
    start_timing();
    start_port(0, 8'd30, 8'd40);
    start_port(1, 8'd60, 8'd3);
    supply_quarters(3);

    // Bad frames, each followed by good copies with the same numbers, except
    // port 1's second message, which is never sent good
    for (int round = 0; round < 2; round++) begin
      wait_quarter_phase(16);
      batch.delete();
      again.delete();
      foreach (cw_cfg.ns[p]) begin
        if (!cw_cfg.active(p)) continue;
        a = cw_dl.quarter_ahead(p, now(), 3);
        if (!cw_cfg.xs[p][(a % 256) / 64]) continue;
        batch.push_back(cw_dl.new_message(p, a, next_dl_seq[p]));
        if (p == 1 && round == 1) continue;
        again.push_back(message_for(p, a));
      end
      send_frame(batch, now(), 1'b1);
      send_frame(again, now() + 300);
    end

    // Four window failures in a row on port 0. The second frame opens with
    // a message that is also early, which counts SEQUENCE and leaves the run,
    // and the third follows a bad frame whose message fails the window too.
    jump = next_dl_seq[0] + 1000;
    for (int i = 0; i < 4; i++) begin
      wait_quarter_phase(16);
      batch.delete();
      a = cw_dl.quarter_ahead(0, now(), 3);
      if (i == 1) begin
        message = cw_dl.new_message(0, cw_dl.quarter_ahead(0, now(), 5), jump + 200);
        message.note = "early outside the window";
        batch.push_back(message);
      end
      if (i == 2) begin
        message = cw_dl.new_message(0, a, jump + 300);
        message.note = "outside the window in a bad frame";
        send_frame('{message}, now(), 1'b1);
      end
      message = cw_dl.new_message(0, a, jump + i);
      message.note = (i == 3) ? "restarts the window" : "outside the window";
      batch.push_back(message);
      add_port1(batch);
      send_frame(batch, now() + 200);
    end
    next_dl_seq[0] = (jump + 4) & 'hffff;
    supply_quarters(2);

    // Port 0 falls back 20 BFs and 40 cycles, 10 BFs into the same quarter
    wait_quarter_phase(30);
    offset = longint'(env.cfg.port[0].tx_offset) + 20 * BF_CYCLES + 40;
    cw_dl.renumber(0, now() + 2, offset);
    env.regs.write(HFH_TX_OFFSET(0), 32'(offset));
    hfh_log::info($sformatf("TX_OFFSET of port 0 written in cycle %0d", now()));
    supply_quarters(4);
    min_cw_sent[0] = 12;
    min_cw_sent[1] = 9;
    finish_downlink();
    stop_and_drain();
  endtask

  virtual task final_checks();
    bit [31:0] value;
    super.final_checks();
    env.regs.read_global_counter(HFH_GCNT_RX_BAD_FRAME, value);
    if (value != cw_dl.global_bad_frame || value != bad_frames)
      hfh_log::error($sformatf("RX_BAD_FRAME %0d, %0d bad frames sent", value, bad_frames));
  endtask
endclass
