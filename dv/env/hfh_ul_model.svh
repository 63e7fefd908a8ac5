typedef enum {
  UL_SEND,   // must be sent
  UL_DROP,   // must not be sent
  UL_EITHER  // timing decides
} hfh_ul_fate_e;

// A message that one uplink flow owes for one group of N BFs
class hfh_ul_message;
  int unsigned     flow;
  int unsigned     port;
  int unsigned     epoch;  // uplink resets seen before the group
  int unsigned     generation;  // enables of the flow before the group
  bit [RFN_W-1:0]  rfn;
  bit              rfn_known;
  bit [Z_W-1:0]    z;
  bit [X_W-1:0]    x;
  int unsigned     n_log2;
  int unsigned     width;
  int unsigned     samples;
  bit              compressed;
  int unsigned     mantissa;
  byte unsigned    data[$];
  hfh_ul_fate_e    fate;
  bit              drop_counted;  // a drop of this message must be counted
  string           reason;
  longint unsigned first_index;  // PCS model index of the first BF
  longint unsigned first_cycle;  // first beat of the first BF
  longint unsigned last_sample_cycle;  // beat holding the last container bit
  longint unsigned due_cycle;  // last beat of the last BF
  longint unsigned deadline_cycle;

  function string describe();
    return $sformatf("flow %0d port %0d rfn %0d Z %0d X %0d", flow, port, rfn, z, x);
  endfunction
endclass

// Receive-side verdict on one BF
class hfh_ul_bf_record;
  hfh_cpri_bf     bf;
  hfh_ul_fate_e   fate;
  string          reason;
  bit [RFN_W-1:0] rfn;  // framer's number from this BF start on
  bit             rfn_known;
endclass

// Radio frame number that each port's framer holds. Where the outcome of an
// event is not specified and the outcomes differ, the number stays unknown
// until the next load whose outcome is.
class hfh_rfn_predictor;
  hfh_cfg          cfg;
  int unsigned     margin = 8;  // cycles before an enable in which a BF may start the port
  int unsigned     enable_window = 2 * BF_CYCLES;  // port writes before the enable takes effect

  // PER PORT
  bit [RFN_W-1:0]  value[NUM_PORTS];
  bit              known[NUM_PORTS];
  bit              loaded[NUM_PORTS];
  bit              fresh[NUM_PORTS];  // no BF start since the framer was cleared
  longint unsigned first_start[NUM_PORTS];  // first beat of the first BF start since the clear
  longint unsigned enabled_at[NUM_PORTS];
  hfh_cpri_bf      previous[NUM_PORTS];  // BF start before the next one
  bit              previous_unsure[NUM_PORTS];  // the port may not have taken it
  bit              after_fall[NUM_PORTS];  // next BF start is not checked for continuity
  bit              low_held[NUM_PORTS];
  bit              low_unsure[NUM_PORTS];  // the framer may or may not still hold it
  bit [7:0]        low_byte[NUM_PORTS];
  bit [Z_W-1:0]    low_z[NUM_PORTS];

  function new(hfh_cfg cfg);
    this.cfg = cfg;
    clear_all();
  endfunction

  // rst_n
  function void clear_all();
    foreach (value[p]) clear(p);
  endfunction

  // Whether the uplink reset clears the number is not specified
  function void forget_all();
    foreach (value[p]) begin
      known[p] = 1'b0;
      previous[p] = null;
      previous_unsure[p] = 1'b0;
      low_held[p] = 1'b0;
      low_unsure[p] = 1'b0;
    end
  endfunction

  function void clear(int unsigned port);
    value[port] = '0;
    known[port] = 1'b1;
    loaded[port] = 1'b0;
    fresh[port] = 1'b1;
    previous[port] = null;
    previous_unsure[port] = 1'b0;
    after_fall[port] = 1'b0;
    low_held[port] = 1'b0;
    low_unsure[port] = 1'b0;
  endfunction

  // A fall of sync discards the byte taken from X=128
  function void sync_fell(int unsigned port);
    low_held[port] = 1'b0;
    low_unsure[port] = 1'b0;
    after_fall[port] = 1'b1;
  endfunction

  // Whether an enable again restarts the number is not specified. BFs fed
  // while the enable writes were under way are undone.
  local function void enable(int unsigned port);
    hfh_cpri_bf edge_bf;
    edge_bf = previous[port];
    enabled_at[port] = cfg.port_enabled_at[port];
    if (fresh[port] || first_start[port] + enable_window >= enabled_at[port]) begin
      clear(port);
    end else begin
      known[port] = 1'b0;
      previous[port] = null;
      previous_unsure[port] = 1'b0;
      low_held[port] = 1'b0;
      low_unsure[port] = 1'b0;
    end
    if (edge_bf != null && edge_bf.beat_cycle[0] + margin >= enabled_at[port]) start(edge_bf, 1'b1);
  endfunction

  local function bit follows(hfh_cpri_bf earlier, hfh_cpri_bf bf);
    bit [RFN_W-1:0] rfn;
    bit [Z_W-1:0] z;
    bit [X_W-1:0] x;
    rfn = earlier.rfn;
    z = earlier.z;
    x = earlier.x;
    hfh_next_bf(rfn, z, x);
    return z == bf.z && x == bf.x;
  endfunction

  // A BF with at least one beat on an enabled port with intake running. An
  // unsure BF may or may not start the port.
  function void start(hfh_cpri_bf bf, bit unsure);
    int unsigned port;
    bit gap;
    bit [RFN_W-1:0] decoded;
    port = bf.port;
    if (cfg.port_enabled_at[port] != enabled_at[port]) enable(port);
    if (bf.beat_cycle[0] < enabled_at[port]) begin
      if (bf.beat_cycle[0] + margin < enabled_at[port]) return;
      unsure = 1'b1;
    end
    if (fresh[port]) begin
      fresh[port] = 1'b0;
      first_start[port] = bf.beat_cycle[0];
    end

    // One more at every BF start with a lower Z than the one before. The
    // number is also 0 until the first load, which conflicts with a wrap
    // before that load, so such a wrap leaves it unknown.
    if (previous[port] != null && bf.z < previous[port].z) begin
      if (unsure || previous_unsure[port] || !loaded[port]) known[port] = 1'b0;
      value[port]++;
    end

    // Whether a discontinuity discards the X=128 byte is not specified
    gap = previous[port] != null && !after_fall[port] && !follows(previous[port], bf);
    if (gap && low_held[port]) low_unsure[port] = 1'b1;

    // BFN words. Whether a BF after a discontinuity gives its byte is not
    // specified either.
    if (bf.x == 8'd128) begin
      low_held[port] = 1'b1;
      low_unsure[port] = unsure || gap;
      low_byte[port] = bf.word0[0];
      low_z[port] = bf.z;
    end else if (bf.x == 8'd192 && low_held[port]) begin
      decoded = {bf.word0[0][3:0], low_byte[port]};
      if (low_z[port] == bf.z && !low_unsure[port] && !unsure) begin
        value[port] = decoded;
        known[port] = 1'b1;
        loaded[port] = 1'b1;
      end else if (decoded != value[port] || !loaded[port]) begin
        known[port] = 1'b0;
      end
      low_held[port] = 1'b0;
    end

    previous[port] = bf;
    previous_unsure[port] = unsure;
    after_fall[port] = 1'b0;
  endfunction
endclass

// Transaction-level model of the uplink: from the BFs that the PCS models sent
// and the configuration, the message every flow owes and whether it must be sent.
class hfh_ul_model extends hfh_bf_listener;
  hfh_cfg          cfg;
  hfh_ul_message   expected[NUM_FLOWS][$];
  int unsigned     epoch;
  int unsigned     generation[NUM_FLOWS];
  int unsigned     groups;

  // PER PORT
  hfh_ul_bf_record history[NUM_PORTS][$];
  bit              port_sync[NUM_PORTS];
  bit              tracking_fresh[NUM_PORTS];  // sync fell, so tracking starts afresh
  longint unsigned unsure_until[NUM_PORTS];  // BFs starting before this are unsure
  bit              intake_stopped;
  int unsigned     active_copy[NUM_PORTS];
  bit              switch_armed[NUM_PORTS];
  int unsigned     switch_copy[NUM_PORTS];
  longint unsigned switch_requested_at[NUM_PORTS];
  longint unsigned switch_armed_at[NUM_PORTS];
  int unsigned     flips[NUM_PORTS];

  // RADIO FRAME NUMBER
  hfh_rfn_predictor predictor;

  // RELAXED SPAN
  longint unsigned relax_from;
  longint unsigned relax_to;
  bit              relax_counted;  // a message of the span that is not sent must count DROPPED

  // DROPS THAT MAY GO UNCOUNTED
  int unsigned     drop_slack[NUM_FLOWS];
  bit              group_open[NUM_FLOWS];
  int unsigned     open_group[NUM_FLOWS];

  int unsigned     unsure_margin = 8;  // cycles around an enable or reset edge
  bit              verbose;

  function new(hfh_cfg cfg);
    this.cfg = cfg;
    predictor = new(cfg);
    verbose = $test$plusargs("UL_VERBOSE");
  endfunction

  // rst_n: nothing owed survives
  function void reset();
    foreach (expected[f]) expected[f].delete();
    foreach (history[p]) history[p].delete();
    predictor.clear_all();
    foreach (active_copy[p]) begin
      active_copy[p] = 0;
      switch_armed[p] = 1'b0;
    end
    foreach (group_open[f]) group_open[f] = 1'b0;
    intake_stopped = 1'b0;
    epoch++;
  endfunction

  // The register helper calls these at the cycle an APB write completes
  function void port_enabled(int unsigned port, longint unsigned cycle);
    history[port].delete();
    unsure_until[port] = cycle + unsure_margin;
  endfunction

  // Sequence numbers restart with every enable, called as the enable write begins
  function void flow_enabled(int unsigned flow);
    if (verbose) hfh_log::info($sformatf("flow %0d enabled", flow));
    generation[flow]++;
  endfunction

  // What the flow still owes may go either way
  function void flow_disabled(int unsigned flow);
    if (verbose) hfh_log::info($sformatf("flow %0d disabled", flow));
    foreach (expected[flow][i])
      if (expected[flow][i].fate == UL_SEND) begin
        expected[flow][i].fate = UL_EITHER;
        expected[flow][i].drop_counted = 1'b0;
        expected[flow][i].reason = "flow disabled before it was sent";
      end
  endfunction

  function void ul_reset_set(longint unsigned cycle);
    intake_stopped = 1'b1;
    foreach (expected[f])
      for (int unsigned i = 0; i < expected[f].size(); i++)
        if (expected[f][i].fate == UL_SEND) begin
          expected[f][i].fate = UL_EITHER;
          expected[f][i].drop_counted = 1'b0;
          expected[f][i].reason = "uplink reset before it was sent";
        end
    foreach (history[p]) history[p].delete();
    predictor.forget_all();
    foreach (group_open[f]) group_open[f] = 1'b0;
  endfunction

  function void ul_reset_cleared(longint unsigned cycle);
    intake_stopped = 1'b0;
    epoch++;
    foreach (unsure_until[p]) unsure_until[p] = cycle + unsure_margin;
  endfunction

  // Table switch accepted by the hardware. A disabled or unsynchronized port
  // flips at once, the others at their next received radio frame start.
  function void ul_switch(int unsigned copy, longint unsigned requested,
                          longint unsigned accepted);
    foreach (switch_armed[p]) begin
      if (!cfg.port[p].enable || !port_sync[p]) begin
        active_copy[p] = copy;
        switch_armed[p] = 1'b0;
        flips[p]++;
        continue;
      end
      switch_armed[p] = 1'b1;
      switch_copy[p] = copy;
      switch_requested_at[p] = requested;
      switch_armed_at[p] = accepted;
    end
  endfunction

  virtual function void sync_changed(int unsigned port, bit sync);
    port_sync[port] = sync;
    if (!sync) begin
      tracking_fresh[port] = 1'b1;
      predictor.sync_fell(port);
    end
    if (!sync && switch_armed[port]) begin
      active_copy[port] = switch_copy[port];
      switch_armed[port] = 1'b0;
      flips[port]++;
    end
  endfunction

  function void relax(longint unsigned from, longint unsigned to);
    relax_from = from;
    relax_to = to;
  endfunction

  // BF INTAKE
  virtual function void bf_done(hfh_cpri_bf bf);
    hfh_ul_bf_record record;
    int unsigned port;
    port = bf.port;
    if (!cfg.port[port].enable || intake_stopped) return;
    if (bf.beat_cycle.size() == 0) return;
    predictor.start(bf, bf.beat_cycle[0] < unsure_until[port]);
    if (bf.beat_cycle[0] < cfg.port_enabled_at[port]) return;

    record = new();
    record.bf = bf;
    record.fate = UL_SEND;
    record.rfn = predictor.value[port];
    record.rfn_known = predictor.known[port];
    if (bf.beat_cycle[0] < unsure_until[port]) begin
      record.fate = UL_EITHER;
      record.reason = "BF at an enable or reset edge";
    end else if (!bf.complete) begin
      record.fate = UL_DROP;
      record.reason = "sync lost inside a BF";
    end else if (tracking_fresh[port]) begin
      // The first whole BF after sync returns starts tracking afresh and is good
      tracking_fresh[port] = 1'b0;
    end else if (history[port].size() == 0) begin
      record.fate = UL_EITHER;
      record.reason = "first BF after a gap";
    end else if (!bf.in_sequence || !follows(history[port][$].bf, bf)) begin
      record.fate = UL_DROP;
      record.reason = "Z or X discontinuity";
    end

    // Table flip at the port's radio frame boundary
    if (switch_armed[port] && bf.z == 0 && bf.x == 0) begin
      if (bf.beat_cycle[0] > switch_armed_at[port]) begin
        active_copy[port] = switch_copy[port];
        switch_armed[port] = 1'b0;
        flips[port]++;
      end else if (bf.beat_cycle[0] > switch_requested_at[port]) begin
        hfh_log::error($sformatf("port %0d radio frame starts while its table switch is checked",
                                 port));
      end
    end

    history[port].push_back(record);
    if (history[port].size() > 16) void'(history[port].pop_front());
    close_groups(port, record);
  endfunction

  local function bit follows(hfh_cpri_bf previous, hfh_cpri_bf bf);
    bit [RFN_W-1:0] rfn;
    bit [Z_W-1:0] z;
    bit [X_W-1:0] x;
    rfn = previous.rfn;
    z = previous.z;
    x = previous.x;
    hfh_next_bf(rfn, z, x);
    return bf.index == previous.index + 1 && z == bf.z && x == bf.x;
  endfunction

  // GROUPS
  local function void close_groups(int unsigned port, hfh_ul_bf_record last);
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      int unsigned n;
      int unsigned group;
      if (!cfg.ul_flow[flow].enable || cfg.ul_flow[flow].port != port) continue;
      n = cfg.ul_n(flow);
      group = (32'(last.bf.z) << 8 | 32'(last.bf.x)) / n;
      if (group_open[flow] && open_group[flow] != group) drop_slack[flow]++;
      group_open[flow] = 1'b1;
      open_group[flow] = group;
      if ((last.bf.x % n) == n - 1) begin
        group_open[flow] = 1'b0;
        build_message(port, flow, n);
      end
    end
  endfunction

  local function void build_message(int unsigned port, int unsigned flow, int unsigned n);
    hfh_ul_message message;
    hfh_ul_bf_record records[$];
    int unsigned depth;
    int offset;
    int unsigned bits;
    int unsigned position;
    longint unsigned enabled_at;

    depth = history[port].size();
    message = new();
    message.flow = flow;
    message.port = port;
    message.epoch = epoch;
    message.generation = generation[flow];
    message.n_log2 = cfg.ul_flow[flow].n_log2;
    message.width = cfg.ul_flow[flow].width;
    message.samples = cfg.ul_flow[flow].samples;
    message.fate = UL_SEND;
    message.drop_counted = 1'b1;

    // Group members, oldest first
    for (int unsigned i = 0; i < n && i < depth; i++) records.push_front(history[port][depth-1-i]);
    if (records.size() < n || records[0].bf.x % n != 0) begin
      message.fate = UL_DROP;
      message.drop_counted = 1'b0;
      message.reason = "group not received whole";
    end else begin
      for (int unsigned i = 1; i < n; i++)
        if (!follows(records[i-1].bf, records[i].bf)) begin
          message.fate = UL_DROP;
          message.drop_counted = 1'b0;
          message.reason = "group not received whole";
        end
    end
    foreach (records[i]) begin
      if (records[i].fate == UL_DROP && message.fate != UL_DROP) begin
        message.fate = UL_DROP;
        message.reason = records[i].reason;
      end else if (records[i].fate == UL_EITHER && message.fate == UL_SEND) begin
        message.fate = UL_EITHER;
        message.drop_counted = 1'b0;
        message.reason = records[i].reason;
      end
    end

    message.rfn = records[0].rfn;
    message.rfn_known = records[0].rfn_known;
    message.z = records[0].bf.z;
    message.x = records[0].bf.x;
    message.first_index = records[0].bf.index;
    message.first_cycle = records[0].bf.beat_cycle[0];

    // Groups before the flow was enabled are owed nothing. A group whose first
    // BF was still arriving, or waiting for its last ring row, at the enable may
    // go either way, as may one within the APB wait states of it.
    enabled_at = cfg.ul_flow_enabled_at[flow];
    if (records[0].bf.beat_cycle[$] + BF_CYCLES + unsure_margin < enabled_at) begin
      if (verbose)
        hfh_log::info($sformatf("owed nothing: %s starts at %0d, flow enabled at %0d",
                                message.describe(), message.first_cycle, enabled_at));
      return;
    end
    if (message.first_cycle < enabled_at + unsure_margin && message.fate == UL_SEND) begin
      message.fate = UL_EITHER;
      message.drop_counted = 1'b0;
      message.reason = "group at the flow enable";
    end

    // Container offset from the copy that applies at the group's radio frame
    offset = cfg.ul_offset(active_copy[port], port, flow);
    bits = cfg.ul_container_bits(flow);
    if (offset < 0) begin
      message.fate = UL_DROP;
      message.reason = "flow has no table entry";
    end else if (offset + bits > 120 * records[0].bf.mult) begin
      hfh_log::error($sformatf("flow %0d container passes the IQ block of port %0d", flow, port));
      return;
    end

    if (message.fate == UL_SEND && message.first_cycle >= relax_from &&
        message.first_cycle <= relax_to) begin
      message.fate = UL_EITHER;
      message.drop_counted = relax_counted;
      message.reason = "ring may be overwritten";
    end

    // Data bits
    if (offset >= 0 && records.size() == n) begin
      message.data = {};
      repeat ((bits * n + 7) / 8) message.data.push_back(8'h00);
      position = 0;
      foreach (records[i]) begin
        for (int unsigned b = 0; b < bits; b++) begin
          if (hfh_get_bit(records[i].bf.iq, offset + b)) hfh_put_bit(message.data, position, 1'b1);
          position++;
        end
      end
      message.last_sample_cycle = records[n-1].bf.iq_bit_cycle(offset + bits - 1);
    end

    // Compressed flows
    message.compressed = cfg.ul_flow[flow].compressed;
    message.mantissa = cfg.ul_flow[flow].mantissa;
    if (message.compressed && message.data.size() != 0) begin
      byte unsigned container[$];
      container = message.data;
      hfh_bfp_model::compress(container, n * message.samples, message.width, message.mantissa,
                              message.data);
    end
    message.due_cycle = records[records.size()-1].bf.beat_cycle[$];
    message.deadline_cycle = message.due_cycle + longint'(cfg.ul_flow[flow].budget) * BF_CYCLES;
    groups++;
    expected[flow].push_back(message);
  endfunction
endclass
