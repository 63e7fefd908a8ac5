// Follows the timing pulses as the design should, renumbering on a jump
class dl_timing_observer extends hfh_component;
  virtual hfh_top_if vif;
  dl_model model;
  int jumps;

  function new(virtual hfh_top_if vif, dl_model model);
    super.new("dl_timing");
    this.vif = vif;
    this.model = model;
  endfunction

  virtual function void sample(longint unsigned cycle);
    if (vif.rst_n !== 1'b1 || vif.tu_hfh_rf_start !== 1'b1) return;
    if (model.time_base.jumps(longint'(cycle), int'(vif.tu_hfh_rfn))) begin
      dl_numbering old = model.time_base.snapshot(-1);
      jumps++;
      model.renumber_all(longint'(cycle));
      model.time_base.before_change();
      model.time_base.pulse(longint'(cycle), int'(vif.tu_hfh_rfn));
      model.time_base.after_change(longint'(cycle) + 33);
      foreach (model.ports[p])
        if (model.ports[p].enable) model.note_first_sent(p, old, longint'(cycle) + 33);
      return;
    end
    model.time_base.pulse(longint'(cycle), int'(vif.tu_hfh_rfn));
  endfunction

  virtual function void reset();
    model.time_base.locked = 1'b0;
  endfunction
endclass

class dl_env;
  virtual hfh_top_if vif;
  hfh_reg_helper regs;
  hfh_cfg cfg;
  dl_time time_base;
  dl_model model;
  dl_mac_driver driver;
  dl_pcs_monitor monitors[NUM_PORTS];
  dl_timing_observer timing;
  dl_capture capture;
  int table_copy;  // downlink copy in use
  int pool_pages;  // free pages after initialization
  int peak_pages;
  bit show_counters;

  function new(virtual hfh_top_if vif, hfh_reg_helper regs, hfh_cfg cfg, int unsigned seed);
    this.vif = vif;
    this.regs = regs;
    this.cfg = cfg;
    time_base = new();
    model = new(time_base, seed);
    driver = new(vif, model, seed);
    foreach (monitors[p]) monitors[p] = new(vif, p, model);
    timing = new(vif, model);
    show_counters = $test$plusargs("DL_COUNTERS");
  endfunction

  function void components(ref hfh_component list[$]);
    list.push_back(timing);
    list.push_back(driver);
    foreach (monitors[p]) list.push_back(monitors[p]);
  endfunction

  function void open_capture(string pcap_path, string dump_path);
    capture = new(pcap_path, dump_path);
    driver.capture = capture;
  endfunction

  // tshark must decode every captured chain as the model built it
  function void check_capture(string pcap_path, string dump_path);
    int status;
    if (capture == null) return;
    capture.close();
    status = $system({"dir=$PWD; while [ \"$dir\" != / ] && [ \"$dir\" != . ] && [ ! -f \"$dir/scripts/pcap_check.py\" ];",
                      " do dir=$(dirname \"$dir\"); done;",
                      " python3 \"$dir/scripts/pcap_check.py\" ", pcap_path, " ", dump_path});
    if (status != 0) model.error($sformatf("pcap_check.py failed with status %0d", status));
  endfunction

  function longint now();
    return longint'(hfh_log::cycle);
  endfunction

  // REGISTERS
  task automatic write(int unsigned address, bit [31:0] data, bit expect_error = 1'b0);
    regs.write(address, data, expect_error);
  endtask

  task automatic read(int unsigned address, output bit [31:0] data);
    regs.read(address, data);
  endtask

  function bit [31:0] flow_word(hfh_dl_flow_cfg_t flow);
    return (32'(flow.enable) << HFH_FLOW_ENABLE_SHIFT) |
           (32'(flow.compressed) << HFH_FLOW_COMPRESSED_SHIFT) |
           (32'(flow.port) << HFH_FLOW_PORT_SHIFT) | (32'(flow.width) << HFH_FLOW_WIDTH_SHIFT) |
           (32'(flow.n_log2) << HFH_FLOW_N_LOG2_SHIFT) |
           (32'(flow.samples) << HFH_FLOW_SAMPLES_SHIFT);
  endfunction

  // Format, ring and window first, since they are locked once enabled
  task automatic write_flow(int f);
    hfh_dl_flow_cfg_t flow = cfg.dl_flow[f];
    hfh_dl_flow_cfg_t disabled = flow;
    disabled.enable = 1'b0;
    write(HFH_DL_FLOW(f), flow_word(disabled));
    write(HFH_DL_SLOT(f), 32'(flow.slot_bytes) << HFH_DL_SLOT_BYTES_SHIFT);
    write(HFH_DL_MAP(f), (32'(flow.map_base) << HFH_DL_MAP_BASE_SHIFT) |
                         (32'(flow.map_size) << HFH_DL_MAP_SIZE_SHIFT));
    write(HFH_DL_SEQ(f), 32'(flow.seq_window) << HFH_DL_SEQ_WINDOW_SHIFT);
    if (flow.enable) write(HFH_DL_FLOW(f), flow_word(flow));
  endtask

  // Disable, then wait until the page buffer has released the flow
  task automatic disable_flow(int f);
    bit [31:0] value;
    cfg.dl_flow[f].enable = 1'b0;
    write(HFH_DL_FLOW(f), flow_word(cfg.dl_flow[f]));
    regs.poll(HFH_DL_FLOW(f), HFH_FLOW_BUSY_MASK, 0, $sformatf("release of flow %0d", f));
  endtask

  // Fill the inactive downlink copy from the same copy of cfg.dl_table and
  // switch to it. Returns the copy now in use.
  task automatic switch_table(output int copy);
    bit [31:0] status;
    read(HFH_TABLE_STATUS, status);
    copy = (status & HFH_TABLE_STATUS_DL_COPY_MASK) ? 0 : 1;
    regs.write_table(1'b1, copy);
    write(HFH_CTRL, regs.ctrl | HFH_CTRL_DL_SWITCH_MASK);
    regs.poll(HFH_TABLE_STATUS, HFH_TABLE_STATUS_DL_BUSY_MASK, 0, "downlink table check");
    read(HFH_TABLE_STATUS, status);
    if (status & HFH_TABLE_STATUS_DL_REFUSED_MASK) begin
      bit [31:0] check;
      read(HFH_DL_CHECK, check);
      model.error($sformatf("downlink table refused, rule %0d index %0d", check[3:0],
                            check[13:8]));
    end else if (!(status & HFH_TABLE_STATUS_DL_DONE_MASK) ||
                 ((status & HFH_TABLE_STATUS_DL_COPY_MASK) != 0) != copy[0]) begin
      model.error($sformatf("downlink table switch not done, status %08x", status));
    end
    table_copy = copy;
  endtask

  task automatic read_pool_size();
    bit [31:0] value;
    read(HFH_FREE_PAGES, value);
    pool_pages = int'(value & HFH_FREE_PAGES_COUNT_MASK);
  endtask

  // Ports, flows and the table. The table goes in before local time locks,
  // so every port flips to it at once.
  task automatic configure();
    int copy;
    regs.write_eth();
    foreach (cfg.port[p]) if (cfg.port[p].enable) regs.write_port(p);
    foreach (cfg.dl_flow[f]) if (cfg.dl_flow[f].enable) write_flow(f);
    read_pool_size();
    copy = cfg.dl_table[0].count() > 0 ? 0 : 1;
    cfg.dl_table[1 - copy] = cfg.dl_table[copy].copy();
    switch_table(copy);
    model.load(cfg, table_copy);
  endtask

  // Counting restarts from the clearing write
  task automatic clear_counters();
    longint at = now();
    regs.clear_counters();
    counters_cleared(at);
  endtask

  function void counters_cleared(longint at);
    foreach (model.flows[f]) begin
      model.lost_base_lo[f] = 0;
      model.lost_base_hi[f] = 0;
      if (model.flows[f].enable) model.start_lost(f, at - model.lost_cycles - 8, at + 8);
    end
    foreach (model.global_count[n]) model.global_count[n] = 0;
    time_base.resyncs = 0;
    model.counted_from = at;
  endfunction

  task automatic sample_pages();
    bit [31:0] value;
    read(HFH_FREE_PAGES, value);
    value &= HFH_FREE_PAGES_COUNT_MASK;
    if (pool_pages - int'(value) > peak_pages) peak_pages = pool_pages - int'(value);
  endtask

  // BFs are checked from a few BFs after lock, once every port has sent
  // what was prepared before it
  function void start_checks(longint from_cycle);
    foreach (monitors[p]) if (cfg.port[p].enable) monitors[p].check_from = from_cycle;
  endfunction

  // END OF RUN
  task automatic wait_idle(longint limit_cycles);
    longint start = now();
    while (!driver.idle() && now() - start < limit_cycles) @(posedge vif.clk);
    if (!driver.idle()) model.error($sformatf("%0d frames never sent", driver.pending.size()));
  endtask

  // Run until every message's BFs have been sent
  task automatic drain();
    longint last = 0;
    foreach (model.messages[i]) begin
      dl_message message = model.messages[i];
      longint end_cycle;
      if (!message.mask[DL_ACCEPTED]) continue;
      end_cycle = time_base.port_start(message.port, message.abs_bf + message.n());
      if (end_cycle > last) last = end_cycle;
    end
    while (now() < last + 4 * DL_BF_CYCLES) @(posedge vif.clk);
  endtask

  task automatic check_counters();
    bit [31:0] value;
    longint lo, hi;

    // Per flow
    foreach (model.flows[f]) begin
      string line = "";
      if (!model.flows[f].enable && !model.flow_used(f)) continue;
      foreach (DL_FLOW_CNT[i]) begin
        hfh_flow_cnt_e id = DL_FLOW_CNT[i];
        longint read_at = now() + 2;
        read(HFH_FLOW_CNT(f, int'(id)), value);
        if (id == CNT_DL_LOST) model.expected_lost(f, read_at, lo, hi);
        else model.expected_flow(f, outcome_of(id), lo, hi);
        compare($sformatf("flow %0d %s", f, id.name()), value, lo, hi);
        line = {line, $sformatf(" %0d", value)};
      end
      if (show_counters) hfh_log::info($sformatf("flow %0d counters%s", f, line));
    end

    // Global
    for (int n = 0; n < NUM_GLOBAL_CNT; n++) begin
      hfh_global_cnt_e id = hfh_global_cnt_e'(n);
      if (!dl_global(id)) continue;
      read(HFH_GLOBAL_CNT(n), value);
      if (id == GCNT_POOL_EXHAUSTED) model.expected_pool(lo, hi);
      else if (id == GCNT_TIMING_RESYNC) lo = time_base.resyncs;
      else lo = model.global_count[n];
      if (id != GCNT_POOL_EXHAUSTED) hi = lo;
      compare(id.name(), value, lo, hi);
    end
  endtask

  function bit dl_global(hfh_global_cnt_e id);
    return id inside {GCNT_RX_BAD_FRAME, GCNT_RX_FILTERED, GCNT_RX_OVERSIZE, GCNT_RX_RUNT,
                      GCNT_RX_CHAIN_OVERRUN, GCNT_RX_EXCESS_MSG, GCNT_RX_UNKNOWN,
                      GCNT_RX_REVISION, GCNT_POOL_EXHAUSTED, GCNT_TIMING_RESYNC,
                      GCNT_RX_FIFO_OVERFLOW};
  endfunction

  function dl_outcome_e outcome_of(hfh_flow_cnt_e id);
    case (id)
      CNT_DL_ACCEPTED:  return DL_ACCEPTED;
      CNT_DL_LATE:      return DL_LATE;
      CNT_DL_EARLY:     return DL_EARLY;
      CNT_DL_DUPLICATE: return DL_DUPLICATE;
      CNT_DL_SEQUENCE:  return DL_SEQUENCE;
      default:          return DL_FORMAT;
    endcase
  endfunction

  function void compare(string name, bit [31:0] value, longint lo, longint hi);
    if (longint'(value) < lo || longint'(value) > hi) begin
      if (lo == hi) model.error($sformatf("counter %s is %0d, expected %0d", name, value, lo));
      else model.error($sformatf("counter %s is %0d, expected %0d to %0d", name, value, lo, hi));
    end
  endfunction

  // Every message of one flow with the model's outcomes, for narrowing a count
  function void show_messages(int flow);
    foreach (model.messages[i]) begin
      dl_message message = model.messages[i];
      dl_frame frame;
      if (message.flow != flow) continue;
      frame = model.frames_by_id(message.frame_id);
      hfh_log::info($sformatf(
          "flow %0d seq %0d BF %0d begins %0d, frame %0d cycles %0d to %0d, mask %b, discard %0d",
          flow, message.seq, message.abs_bf, model.begin_cycle(message.port, message.abs_bf),
          message.frame_id, frame == null ? -1 : frame.first_cycle,
          frame == null ? -1 : frame.last_cycle, message.mask, message.discard));
    end
  endfunction

  // Final checks and summary
  task automatic finish();
    int show_flow;
    if ($value$plusargs("DL_SHOW=%d", show_flow)) show_messages(show_flow);
    foreach (monitors[p]) if (cfg.port[p].enable) monitors[p].check_alive(now());
    check_counters();
    model.summary();
    hfh_log::info($sformatf("dl: %0d messages in %0d frames, %0d unresolved, %0d BFs checked",
                            model.messages.size(), model.frames.size(), model.unresolved(),
                            checked_bfs()));
  endtask

  function longint checked_bfs();
    longint total = 0;
    foreach (monitors[p]) total += monitors[p].bf_checked;
    return total;
  endfunction
endclass
