// TUNNEL REGISTERS

class hfh_cw_map;
  static function int unsigned ns_low(int unsigned port);
    return 32'h0300 + 32'h10 * port;
  endfunction

  static function int unsigned ns_high(int unsigned port);
    return 32'h0304 + 32'h10 * port;
  endfunction

  static function int unsigned ctrl(int unsigned port);
    return 32'h0308 + 32'h10 * port;
  endfunction

  static function int unsigned counter(int unsigned port, int unsigned kind);
    return 32'h9080 + 32'h40 * port + 4 * kind;
  endfunction
endclass

// Selection of every port as software wrote it
class hfh_cw_cfg;
  hfh_cfg          cfg;
  bit [63:0]       ns[NUM_PORTS];
  bit [3:0]        xs[NUM_PORTS];
  int unsigned     seq_window[NUM_PORTS];
  longint unsigned active_at[NUM_PORTS];  // cycle of the enabling write

  function new(hfh_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void clear();
    foreach (ns[p]) begin
      ns[p] = 0;
      xs[p] = 0;
      seq_window[p] = 0;
    end
  endfunction

  function bit active(int unsigned port);
    return cfg.port[port].enable && ns[port] != 0 && xs[port] != 0;
  endfunction

  function bit tunneled(int unsigned port, int unsigned x);
    return active(port) && ns[port][x%64] && xs[port][x/64];
  endfunction

  function int unsigned tcw_bytes(int unsigned port);
    return option_tcw_bytes(OPTION_W'(cfg.port[port].option));
  endfunction

  function int unsigned words(int unsigned port);
    return $countones(ns[port]);
  endfunction

  function int unsigned data_bytes(int unsigned port);
    return words(port) * tcw_bytes(port);
  endfunction

  // Position of subchannel ns in the message data
  function int unsigned rank(int unsigned port, int unsigned ns_index);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < ns_index; i++) if (ns[port][i]) count++;
    return count;
  endfunction
endclass

// UPLINK MODEL

class hfh_cw_ul_message;
  int unsigned     port;
  int unsigned     epoch;
  bit [RFN_W-1:0]  rfn;
  bit              rfn_known;
  bit [Z_W-1:0]    z;
  bit [X_W-1:0]    x;
  byte unsigned    data[$];
  hfh_ul_fate_e    fate;
  bit              drop_sure;  // not sent means counted as dropped
  bit              drop_maybe;  // not sent may be counted
  string           reason;
  longint unsigned due_cycle;

  function string describe();
    return $sformatf("control words of port %0d rfn %0d Z %0d X %0d", port, rfn, z, x);
  endfunction
endclass

// The quarters every active port owes, from the BFs that the PCS models sent
class hfh_cw_ul_model extends hfh_bf_listener;
  hfh_cw_cfg        cw_cfg;
  hfh_cw_ul_message expected[NUM_PORTS][$];
  int unsigned      epoch;
  int unsigned      quarters[NUM_PORTS];  // complete quarters owed since the last clear
  bit               staging_may_drop;  // heavy load, a good quarter may be dropped
  longint unsigned  unsure_until[NUM_PORTS];
  longint unsigned  unsure_margin = 8;
  bit               intake_stopped;

  // PER PORT
  hfh_cpri_bf       quarter_bfs[NUM_PORTS][$];  // BFs of the quarter being received
  bit               quarter_bad[NUM_PORTS];
  bit               quarter_unsure[NUM_PORTS];
  hfh_cpri_bf       previous[NUM_PORTS];
  bit [RFN_W-1:0]   quarter_rfn[NUM_PORTS];
  bit               quarter_rfn_known[NUM_PORTS];

  // The framer numbers every BF of an enabled port, tunneled or not
  hfh_rfn_predictor predictor;

  function new(hfh_cw_cfg cw_cfg);
    this.cw_cfg = cw_cfg;
    predictor = new(cw_cfg.cfg);
  endfunction

  function void forget_port(int unsigned port);
    quarter_bfs[port].delete();
    previous[port] = null;
  endfunction

  function void reset();
    foreach (expected[p]) begin
      expected[p].delete();
      forget_port(p);
    end
    predictor.clear_all();
    intake_stopped = 1'b0;
    epoch++;
  endfunction

  virtual function void sync_changed(int unsigned port, bit sync);
    if (!sync) predictor.sync_fell(port);
  endfunction

  function void port_enabled(int unsigned port, longint unsigned cycle);
    forget_port(port);
    unsure_until[port] = cycle + unsure_margin;
  endfunction

  // Staged messages are dropped without being counted
  function void ul_reset_set(longint unsigned cycle);
    intake_stopped = 1'b1;
    foreach (expected[p]) begin
      foreach (expected[p][i])
        if (expected[p][i].fate != UL_DROP) begin
          expected[p][i].fate = UL_EITHER;
          expected[p][i].drop_sure = 1'b0;
          expected[p][i].drop_maybe = 1'b0;
          expected[p][i].reason = "uplink reset before it was sent";
        end
      forget_port(p);
    end
    predictor.forget_all();
  endfunction

  function void ul_reset_cleared(longint unsigned cycle);
    intake_stopped = 1'b0;
    epoch++;
    foreach (unsure_until[p]) unsure_until[p] = cycle + unsure_margin;
  endfunction

  local function bit follows(hfh_cpri_bf earlier, hfh_cpri_bf bf);
    bit [RFN_W-1:0] rfn;
    bit [Z_W-1:0] z;
    bit [X_W-1:0] x;
    rfn = earlier.rfn;
    z = earlier.z;
    x = earlier.x;
    hfh_next_bf(rfn, z, x);
    return bf.index == earlier.index + 1 && z == bf.z && x == bf.x;
  endfunction

  virtual function void bf_done(hfh_cpri_bf bf);
    int unsigned port;
    bit gap;
    bit good;
    bit unsure;
    bit joined;
    bit [RFN_W-1:0] rfn;
    bit rfn_known;
    port = bf.port;
    if (intake_stopped || !cw_cfg.cfg.port[port].enable || bf.beat_cycle.size() == 0) return;
    predictor.start(bf, bf.beat_cycle[0] < unsure_until[port]);
    rfn = predictor.value[port];
    rfn_known = predictor.known[port];
    if (!cw_cfg.active(port) || bf.beat_cycle[0] < cw_cfg.active_at[port]) return;

    // Goodness as the receive side judges it
    gap = previous[port] == null;
    joined = !gap && bf.in_sequence && follows(previous[port], bf);
    good = bf.complete && joined;
    unsure = bf.beat_cycle[0] < unsure_until[port];

    previous[port] = bf.complete ? bf : null;

    // Quarters
    if (bf.x % CW_MSG_BFS == 0) begin
      quarter_bfs[port].delete();
      quarter_rfn[port] = rfn;
      quarter_rfn_known[port] = rfn_known;
      quarter_bad[port] = !good && !gap;
      quarter_unsure[port] = unsure || gap;
    end else if (quarter_bfs[port].size() == 0 || !follows(quarter_bfs[port][$], bf)) begin
      quarter_bfs[port].delete();
      return;
    end else begin
      if (!good) quarter_bad[port] = 1'b1;
      if (unsure) quarter_unsure[port] = 1'b1;
    end
    quarter_bfs[port].push_back(bf);
    if (quarter_bfs[port].size() == CW_MSG_BFS) close_quarter(port);
  endfunction

  local function void close_quarter(int unsigned port);
    hfh_cw_ul_message message;
    hfh_cpri_bf bfs[$];
    hfh_cpri_bf first;
    int unsigned t;
    bfs = quarter_bfs[port];
    quarter_bfs[port].delete();
    first = bfs[0];
    if (!cw_cfg.xs[port][first.x/CW_MSG_BFS]) return;
    message = new();
    message.port = port;
    message.epoch = epoch;
    message.rfn = quarter_rfn[port];
    message.rfn_known = quarter_rfn_known[port];
    message.z = first.z;
    message.x = first.x;
    message.due_cycle = bfs[$].beat_cycle[$];
    message.fate = UL_SEND;
    message.drop_sure = 1'b1;
    message.drop_maybe = 1'b1;

    // The first BF fails the continuity check after a discontinuity or a gap,
    // so the quarter is dropped. Whether that drop counts is left open because
    // the discontinuity also cuts it.
    if (quarter_bad[port]) begin
      message.fate = UL_DROP;
      message.reason = "a BF of the quarter is not good";
    end
    if (quarter_unsure[port]) begin
      if (message.fate != UL_DROP) message.fate = UL_EITHER;
      message.drop_sure = 1'b0;
      if (message.reason == "") message.reason = "quarter at an enable, reset or gap";
    end
    if (message.fate == UL_SEND && staging_may_drop) begin
      message.fate = UL_EITHER;
      message.reason = "staging may be full";
    end

    // Tunneled words in ascending Ns, t bytes each
    t = cw_cfg.tcw_bytes(port);
    for (int unsigned ns_index = 1; ns_index < CW_NS_COUNT; ns_index++) begin
      if (!cw_cfg.ns[port][ns_index]) continue;
      for (int unsigned j = 0; j < t; j++) message.data.push_back(bfs[ns_index].word0[j]);
    end
    quarters[port]++;
    expected[port].push_back(message);
  endfunction
endclass

// UPLINK SCOREBOARD

class hfh_cw_ul_scoreboard extends hfh_cw_checker;
  hfh_cfg           cfg;
  hfh_cw_cfg        cw_cfg;
  hfh_cw_ul_model   model;
  bit [SEQ_W-1:0]   next_seq[NUM_PORTS];
  int unsigned      seq_epoch[NUM_PORTS];
  int unsigned      sent[NUM_PORTS];
  int unsigned      dropped_min[NUM_PORTS];
  int unsigned      dropped_max[NUM_PORTS];
  int unsigned      skipped_allowed[NUM_PORTS];  // either-way quarters not sent
  longint unsigned  wait_max;  // cycles from due to the header
  bit               verbose;

  function new(hfh_cfg cfg, hfh_cw_cfg cw_cfg, hfh_cw_ul_model model);
    this.cfg = cfg;
    this.cw_cfg = cw_cfg;
    this.model = model;
    verbose = $test$plusargs("UL_VERBOSE");
  endfunction

  function void reset();
    foreach (next_seq[p]) begin
      next_seq[p] = 0;
      seq_epoch[p] = model.epoch;
    end
    clear_counts();
  endfunction

  function void clear_counts();
    foreach (sent[p]) begin
      sent[p] = 0;
      dropped_min[p] = 0;
      dropped_max[p] = 0;
      skipped_allowed[p] = 0;
      model.quarters[p] = 0;
    end
  endfunction

  // Sequence numbers restart when the tunnel becomes active
  function void restart(int unsigned port);
    next_seq[port] = 0;
    seq_epoch[port] = model.epoch;
  endfunction

  local function int unsigned get16(hfh_eth_frame frame, int unsigned at);
    return {frame.data[at], frame.data[at+1]};
  endfunction

  virtual function string check(hfh_eth_frame frame, int unsigned at, string prefix,
                                int unsigned position, bit c_bit);
    int unsigned port;
    int unsigned size;
    int unsigned t;
    string where;
    hfh_cw_ul_message message;

    size = get16(frame, at + 2);
    port = frame.data[at+4];
    where = $sformatf("%s message %0d", prefix, position);
    if (frame.data[at][7:4] != cfg.eth.revision)
      hfh_log::error($sformatf("%s: revision %0d", where, frame.data[at][7:4]));
    if (frame.data[at][3:1] != 0) hfh_log::error($sformatf("%s: reserved bits set", where));
    if (port >= NUM_PORTS || !cw_cfg.active(port)) begin
      hfh_log::error($sformatf("%s: control-word message with flow byte %02x", where, port));
      return common_header(frame.data[at][7:4], c_bit, frame.data[at+1], size);
    end

    // Owed quarters up to this one
    message = null;
    while (model.expected[port].size() != 0) begin
      hfh_cw_ul_message head;
      head = model.expected[port].pop_front();
      if (head.z == frame.data[at+8] && head.x == frame.data[at+9]) begin
        message = head;
        break;
      end
      skipped(head);
    end
    if (message == null) begin
      hfh_log::error($sformatf("%s: port %0d Z %0d X %0d is not owed a control-word message",
                               where, port, frame.data[at+8], frame.data[at+9]));
      return common_header(frame.data[at][7:4], c_bit, frame.data[at+1], size);
    end
    if (message.fate == UL_DROP)
      hfh_log::error($sformatf("%s: sent although %s (%s)", where, message.reason,
                               message.describe()));

    // Header
    t = cw_cfg.tcw_bytes(port);
    if (size != MSG_HDR_BYTES + message.data.size())
      hfh_log::error($sformatf("%s: payload size %0d, expected %0d (%s)", where, size,
                               MSG_HDR_BYTES + message.data.size(), message.describe()));
    if (message.epoch != seq_epoch[port]) begin
      seq_epoch[port] = message.epoch;
      next_seq[port] = 0;
    end
    if (get16(frame, at + 5) != next_seq[port])
      hfh_log::error($sformatf("%s: sequence %0d, expected %0d (%s)", where,
                               get16(frame, at + 5), next_seq[port], message.describe()));
    next_seq[port] = get16(frame, at + 5) + 1;
    if (message.rfn_known && frame.data[at+7] != message.rfn[7:0])
      hfh_log::error($sformatf("%s: rfn %0d, expected %0d (%s)", where, frame.data[at+7],
                               message.rfn[7:0], message.describe()));
    if (frame.data[at+10] != 8'(t))
      hfh_log::error($sformatf("%s: format byte %02x, expected t = %0d (%s)", where,
                               frame.data[at+10], t, message.describe()));
    if (frame.data[at+11] != 8'(CW_NLOG2))
      hfh_log::error($sformatf("%s: byte 11 is %02x (%s)", where, frame.data[at+11],
                               message.describe()));

    // Words
    for (int unsigned i = 0; i < message.data.size() && i + MSG_HDR_BYTES < size; i++)
      if (frame.data[at+12+i] != message.data[i]) begin
        hfh_log::error($sformatf("%s: data byte %0d (Ns %0d byte %0d) is %02x, expected %02x (%s)",
                                 where, i, ns_of(port, i / t), i % t, frame.data[at+12+i],
                                 message.data[i], message.describe()));
        break;
      end
    if (frame.byte_cycle(at) > message.due_cycle &&
        frame.byte_cycle(at) - message.due_cycle > wait_max)
      wait_max = frame.byte_cycle(at) - message.due_cycle;
    sent[port]++;
    return common_header(cfg.eth.revision, c_bit, cfg.eth.type_cw,
                         MSG_HDR_BYTES + message.data.size());
  endfunction

  local function int unsigned ns_of(int unsigned port, int unsigned word);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < CW_NS_COUNT; i++)
      if (cw_cfg.ns[port][i]) begin
        if (count == word) return i;
        count++;
      end
    return 0;
  endfunction

  local function void skipped(hfh_cw_ul_message head);
    if (verbose) hfh_log::info($sformatf("not sent: %s, %s", head.describe(), head.reason));
    if (head.fate == UL_SEND)
      hfh_log::error($sformatf("control-word message missing: %s", head.describe()));
    if (head.fate == UL_EITHER) skipped_allowed[head.port]++;
    if (head.drop_sure && head.epoch == model.epoch) dropped_min[head.port]++;
    if (head.drop_maybe) dropped_max[head.port]++;
  endfunction

  function void drain();
    foreach (model.expected[p])
      while (model.expected[p].size() != 0) skipped(model.expected[p].pop_front());
  endfunction

  local function string common_header(int unsigned revision, bit c_bit, int unsigned kind,
                                      int unsigned size);
    return $sformatf("{\"revision\": %0d, \"c\": %0d, \"type\": %0d, \"size\": %0d}", revision,
                     c_bit, kind, size);
  endfunction
endclass
