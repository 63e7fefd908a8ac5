// Both directions at once on four option-9 ports, 96 units. The downlink
// environment leads, and the uplink checks come from an uplink test object on
// the same environment.
class duplex_base_test extends dl_base_test;
  ul_base_test ul;

  function new(hfh_env env, string name);
    super.new(env, name);
    ul = new(env, name);
    ul.latency_limit_ns = 3000.0;
  endfunction

  function void setup_ports();
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, 9, 0);
  endfunction

  // 64 uplink flows of 180-bit containers at N = 8, packed, 16 per port
  virtual task setup_uplink();
    for (int unsigned p = 0; p < NUM_PORTS; p++) ul.setup_flows(p, 16 * p, 16, 15, 6, 3);
    ul.setup_table('0);
  endtask

  // Uplink flows and table go in while the ports are still disabled, so the
  // uplink ports flip at once even when their PCS links are in sync
  virtual task configure();
    bit enable[NUM_PORTS];
    foreach (enable[p]) begin
      enable[p] = env.cfg.port[p].enable;
      env.cfg.port[p].enable = 1'b0;
      if (enable[p]) env.regs.write_port(p);
    end
    dl.configure();
    setup_uplink();
    foreach (enable[p]) begin
      env.cfg.port[p].enable = enable[p];
      if (enable[p]) env.regs.write_port(p);
    end
    dl.model.load(env.cfg, dl.table_copy);
  endtask

  // Aligned BF starts, the worst case for the uplink latency
  task automatic start_uplink();
    for (int unsigned p = 0; p < NUM_PORTS; p++) ul.start_port(p, 8'd20, 8'd0, 3, BEATS_BACK_TO_BACK);
    hfh_log::info($sformatf("uplink BF Z = 20, X = 0 starts in cycle %0d on every port",
                            env.pcs_rx[0].window_start));
  endtask

  task automatic sample_pages_while(ref bit sampling);
    while (sampling) begin
      dl.sample_pages();
      env.wait_cycles(BF_CYCLES / 2);
    end
  endtask

  // Uplink messages can leave before the clear once the PCS links run
  virtual function void counters_cleared(longint cycle);
    env.ul_scoreboard.counters_cleared(longint'(cycle));
  endfunction

  virtual task final_checks();
    super.final_checks();
    ul.final_checks();
  endtask
endclass

// Full load both ways: 64 flows each way at N = 8, 32 us of downlink delay
// variation, the MAC draining the uplink at 50 Gb/s
class duplex_full_load_test extends duplex_base_test;
  bit sampling;

  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    setup_ports();
    for (int f = 0; f < NUM_FLOWS; f++) set_flow(f, f / 16, 15, 6, 3);
    for (int f = 0; f < NUM_FLOWS; f++) add_entry(f / 16, f);
    // The receive stream runs at 50 Gb/s here, and the frames of all 64 flows
    // due together take up to about 700 cycles to pass, which the shortest
    // lead of 12 BFs covers. The 32 us of variation come on top.
    traffic.lead_min = 12 * BF_CYCLES;
    traffic.lead_max = traffic.lead_min + 10_692;
    traffic.pack_window = 16;
    dl.driver.line_rate = 1'b1;
    start();
    start_uplink();
    // The port enables of the set-up discard the flows, whose commits are
    // dropped uncounted until FLOW_BUSY clears
    for (int f = 0; f < NUM_FLOWS; f++) begin
      env.regs.poll(HFH_DL_FLOW(f), HFH_FLOW_BUSY_MASK, 0, $sformatf("release of flow %0d", f));
    end
    traffic.use_enabled_flows();
    bfs = 320;
    standard_traffic(bfs);
    sampling = 1'b1;
    fork
      sample_pages_while(sampling);
    join_none
    finish_traffic();
    sampling = 1'b0;
    ul.stop_and_drain();
    hfh_log::metric("duplex_peak_pages", $sformatf("%0d", dl.peak_pages));
    hfh_log::info($sformatf("peak %0d of %0d pool pages with the uplink at full load",
                            dl.peak_pages, dl.pool_pages));
  endtask

  virtual task final_checks();
    super.final_checks();
    foreach (dl.model.messages[i]) begin
      if (dl.model.messages[i].mask != (dl_mask_t'(1) << DL_ACCEPTED)) begin
        dl.model.error($sformatf("%s not accepted: %s", dl.model.messages[i].describe(),
                                 dl_outcome_names(dl.model.messages[i].mask)));
        break;
      end
    end
  endtask
endclass

// A downlink burst that needs more pages than the pool holds while the uplink
// runs at full load. Every message takes one page of its own and nothing is
// freed during the burst, so exactly the messages after the first FREE_PAGES
// ones find the pool empty.
class duplex_pool_burst_test extends duplex_base_test;
  int exhausted;

  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bit [31:0] free;
    bit [31:0] status;
    dl_message burst[$];
    dl_frame frame;
    longint first_bf;
    setup_ports();
    for (int f = 0; f < 8; f++) set_flow(f, 0, 8, 1, 0, 256);
    for (int f = 0; f < 8; f++) add_entry(0, f);
    dl.driver.line_rate = 1'b1;
    start();
    start_uplink();
    run_bfs(30);

    // 8 flows x 140 BFs from 30 BFs ahead, 64 messages a frame, all due now
    dl.read(HFH_FREE_PAGES, free);
    free &= HFH_FREE_PAGES_COUNT_MASK;
    if (int'(free) != dl.pool_pages)
      dl.model.error($sformatf("%0d pages free before the burst, pool is %0d", free,
                               dl.pool_pages));
    first_bf = port_bf(0) + 30;
    for (longint a = first_bf; a < first_bf + 140; a++)
      for (int f = 0; f < 8; f++) begin
        burst.push_back(dl.model.new_message(f, a, traffic.next_seq[f]));
        traffic.next_seq[f]++;
      end
    exhausted = burst.size() - int'(free);
    foreach (burst[i]) burst[i].pool_empty = i >= int'(free);
    foreach (burst[i]) begin
      if (frame == null) frame = dl.model.new_frame();
      frame.add(burst[i]);
      if (frame.messages.size() == MAX_MSGS_PER_FRAME || i == burst.size() - 1) begin
        frame.due_cycle = env.cycle;
        dl.driver.push(frame);
        frame = null;
      end
    end
    hfh_log::info($sformatf("burst of %0d messages, %0d pages free, %0d must find none",
                            burst.size(), free, exhausted));
    dl.wait_idle(40 * BF_CYCLES);
    dl.read(HFH_FREE_PAGES, free);
    if ((free & HFH_FREE_PAGES_COUNT_MASK) != 0)
      dl.model.error($sformatf("%0d pages free after the burst", free & HFH_FREE_PAGES_COUNT_MASK));
    dl.read(HFH_ERR_STATUS, status);
    if ((status & (1 << GCNT_POOL_EXHAUSTED)) == 0)
      dl.model.error("ERR_STATUS.POOL_EXHAUSTED not set");

    // Normal traffic once the burst has played
    run_bfs(150);
    traffic.use_enabled_flows();
    standard_traffic(60);
    bfs = 120;
    finish_traffic();
    ul.stop_and_drain();
  endtask

  virtual task final_checks();
    longint lo;
    longint hi;
    super.final_checks();
    dl.model.expected_pool(lo, hi);
    if (lo != exhausted || hi != exhausted)
      dl.model.error($sformatf("model expects %0d to %0d pool failures, the test %0d", lo, hi,
                               exhausted));
  endtask
endclass

// CTRL.CNT_CLEAR while counter events flow both ways. Reads right after the
// clear return only events raised since, and the final counts cover exactly
// the events after the clear.
class duplex_counter_clear_test extends duplex_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  // 4 uplink flows per port
  virtual task setup_uplink();
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      for (int unsigned i = 0; i < 4; i++) ul.setup_flow(32 + 4 * p + i, p, 12 + i, 3, i);
    ul.setup_table('0);
  endtask

  longint at;
  longint read_at[$];
  bit [31:0] ul_value[$];
  bit [31:0] dl_value[$];

  virtual task body();
    bit [31:0] value;
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, 5, 50 * p);
    for (int f = 0; f < 8; f++) set_flow(f, f / 2, 9 + f, 2, f % 3);
    for (int f = 0; f < 8; f++) add_entry(f / 2, f);
    dl.driver.line_rate = 1'b1;
    start();
    start_uplink();
    traffic.use_enabled_flows();
    standard_traffic(200);
    run_bfs(80);

    // Clear, the access cycle taken from the bus. The access phase begins on a
    // falling edge, where the cycle count may not have moved on yet, so it is
    // read 1 ps later.
    fork
      env.regs.write(HFH_CTRL, env.regs.ctrl | HFH_CTRL_CNT_CLEAR_MASK);
    join_none
    @(env.apb.access_phase);
    #1;
    at = longint'(env.cycle);
    env.apb.bus.get(1);
    env.apb.bus.put(1);
    env.ul_scoreboard.counters_cleared(longint'(at));
    dl.counters_cleared(at);

    // Reads that follow at once, and 20 BFs later, judged once every message
    // has been sent
    for (int i = 0; i < 8; i++) begin
      longint unsigned access;
      if (i == 4) run_bfs(20);
      ul.read_flow_counter_at(32 + 5 * (i % 4), HFH_CNT_UL_SENT, value, access);
      read_at.push_back(longint'(access));
      ul_value.push_back(value);
      read_at.push_back(longint'(env.cycle) + 2);
      dl.read(HFH_FLOW_CNT(2 * (i % 4) + i / 4, int'(CNT_DL_ACCEPTED)), value);
      dl_value.push_back(value);
    end
    bfs = 200;
    finish_traffic();
    ul.stop_and_drain();
  endtask

  virtual task final_checks();
    super.final_checks();
    foreach (ul_value[i]) begin
      int unsigned ul_flow = 32 + 5 * (i % 4);
      int dl_flow = 2 * (i % 4) + i / 4;
      int unsigned lo;
      int unsigned hi;
      longint dl_lo;
      longint dl_hi;
      env.ul_scoreboard.sent_range(ul_flow, read_at[2*i], lo, hi);
      if (ul_value[i] < lo || ul_value[i] > hi)
        hfh_log::error($sformatf("flow %0d SENT read %0d %0d cycles after the clear, %0d to %0d expected",
                                 ul_flow, ul_value[i], read_at[2*i] - at, lo, hi));
      dl.model.expected_flow(dl_flow, DL_ACCEPTED, dl_lo, dl_hi, read_at[2*i+1]);
      if (dl_value[i] < dl_lo || dl_value[i] > dl_hi || (i >= 4 && dl_lo == 0))
        hfh_log::error($sformatf("flow %0d ACCEPTED read %0d %0d cycles after the clear, %0d to %0d expected",
                                 dl_flow, dl_value[i], read_at[2*i+1] - at, dl_lo, dl_hi));
    end
  endtask
endclass

// Every transmitted BF start with its Z and X
class duplex_start_probe extends hfh_component;
  virtual hfh_top_if vif;
  longint start_cycle[NUM_PORTS][$];
  int start_z[NUM_PORTS][$];
  int start_x[NUM_PORTS][$];

  function new(virtual hfh_top_if vif);
    super.new("bf_starts");
    this.vif = vif;
  endfunction

  virtual function void sample(longint unsigned cycle);
    if (vif.rst_n !== 1'b1) return;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (vif.hfh_pcs_tx_valid[p] === 1'b1 && vif.hfh_pcs_tx_bf_start[p] === 1'b1) begin
        start_cycle[p].push_back(longint'(cycle));
        start_z[p].push_back(int'(vif.hfh_pcs_tx_z[p]));
        start_x[p].push_back(int'(vif.hfh_pcs_tx_x[p]));
      end
    end
  endfunction
endclass

// A TX_OFFSET write on one port, then a resynchronization of every port, with
// frames flowing both ways throughout. Traffic is made a few BFs at a time in
// the numbering of the moment, so messages made before a jump arrive after it
// and are judged against the new numbering.
class duplex_renumber_test extends duplex_base_test;
  bit feeding;
  duplex_start_probe probe;

  function new(hfh_env env, string name);
    super.new(env, name);
    probe = new(env.vif);
    env.add(probe);
  endfunction

  function longint start_phase(int port);
    return (dl.time_base.port_start(port, 0) % DL_BF_CYCLES + DL_BF_CYCLES) % DL_BF_CYCLES;
  endfunction

  // The new numbering takes effect 33 cycles after the event. No BF of the
  // new numbering starts before that unless the old one starts it too, and
  // from then on every start is the new numbering's, on its boundary and
  // with its Z and X. The old phase is that of the port's BF starts before.
  // Three cycles either side allow for where the APB write is taken.
  task automatic check_starts(int port, longint event_cycle, longint old_phase, string what);
    longint new_phase = start_phase(port);
    int seen = 0;
    foreach (probe.start_cycle[port][i]) begin
      longint cycle = probe.start_cycle[port][i];
      longint bf = dl.time_base.port_bf_at(port, cycle);
      bit on_new = ((cycle - new_phase) % DL_BF_CYCLES + DL_BF_CYCLES) % DL_BF_CYCLES == 0;
      bit on_old = ((cycle - old_phase) % DL_BF_CYCLES + DL_BF_CYCLES) % DL_BF_CYCLES == 0;
      if (cycle > event_cycle + 3 && cycle < event_cycle + 30 && on_new && !on_old)
        dl.model.error($sformatf("%s: port %0d starts a BF of the new numbering in cycle %0d, %0d cycles after",
                                 what, port, cycle, cycle - event_cycle));
      if (cycle >= event_cycle + 36 && cycle < event_cycle + 4 * DL_BF_CYCLES) begin
        seen++;
        if (!on_new || probe.start_z[port][i] != dl_abs_z(bf) ||
            probe.start_x[port][i] != dl_abs_x(bf))
          dl.model.error($sformatf("%s: port %0d BF start in cycle %0d with Z %0d X %0d, expected Z %0d X %0d%s",
                                   what, port, cycle, probe.start_z[port][i],
                                   probe.start_x[port][i], dl_abs_z(bf), dl_abs_x(bf),
                                   on_new ? "" : " on a BF boundary of the new numbering"));
      end
    end
    if (seen < 3)
      dl.model.error($sformatf("%s: port %0d started %0d BFs in the 4 BFs after the change", what,
                               port, seen));
  endtask

  // 4 uplink flows per port
  virtual task setup_uplink();
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      for (int unsigned i = 0; i < 4; i++) ul.setup_flow(32 + 4 * p + i, p, 12 + i, 3, i);
    ul.setup_table('0);
  endtask

  // LOST of every flow against the model, some BFs after each jump
  task automatic check_lost(string when);
    bit [31:0] value;
    longint lo;
    longint hi;
    longint discarded;
    foreach (dl.model.flows[f]) begin
      longint read_at = env.cycle + 2;
      if (!dl.model.flows[f].enable) continue;
      dl.read(HFH_FLOW_CNT(f, int'(CNT_DL_LOST)), value);
      dl.model.expected_lost(f, read_at, lo, hi);
      discarded = 0;
      foreach (dl.model.messages[i])
        if (dl.model.messages[i].flow == f && dl.model.messages[i].discard == DL_CHECK_YES)
          discarded++;
      hfh_log::info($sformatf("%s: flow %0d LOST %0d, expected %0d to %0d, %0d stored messages discarded",
                              when, f, value, lo, hi, discarded));
      if (value < lo || value > hi)
        dl.model.error($sformatf("%s: flow %0d LOST %0d, expected %0d to %0d", when, f, value,
                                 lo, hi));
    end
  endtask

  task automatic feed();
    longint from_cycle = env.cycle + traffic.lead_max + 4 * BF_CYCLES;
    while (feeding) begin
      traffic.make(from_cycle, from_cycle + 8 * BF_CYCLES);
      from_cycle += 8 * BF_CYCLES;
      run_bfs(8);
    end
  endtask

  virtual task body();
    longint at;
    longint taken;
    longint old_phase[NUM_PORTS];
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, 5, 50 * p + 7);
    for (int f = 0; f < 8; f++) set_flow(f, f / 2, 9 + f, 2, f % 3);
    for (int f = 0; f < 8; f++) add_entry(f / 2, f);
    dl.driver.line_rate = 1'b1;
    start();
    start_uplink();
    traffic.use_enabled_flows();
    feeding = 1'b1;
    fork
      feed();
    join_none
    run_bfs(60);
    check_lost("before");

    // Port 1 falls back 37 BFs and 5 cycles
    env.wait_cycles(env.rng.range(0, BF_CYCLES - 1));
    if (!$test$plusargs("NO_OFFSET_WRITE")) begin
      at = env.cycle + 2;
      dl.model.renumber(1, at);
      env.cfg.port[1].tx_offset += TX_OFFSET_W'(37 * BF_CYCLES + 5);
      dl.time_base.tx_offset[1] = longint'(env.cfg.port[1].tx_offset);
      dl.model.ports[1].tx_offset = dl.time_base.tx_offset[1];
      old_phase[1] = (start_phase(1) + DL_BF_CYCLES - 5) % DL_BF_CYCLES;
      fork
        env.regs.write(HFH_TX_OFFSET(1), 32'(env.cfg.port[1].tx_offset));
      join_none
      @(env.apb.access_phase);
      taken = longint'(env.cycle);
      env.apb.bus.get(1);
      env.apb.bus.put(1);
      hfh_log::info($sformatf("TX_OFFSET of port 1 written in cycle %0d", taken));
    end
    run_bfs(20);
    check_lost("after the offset write");
    if (!$test$plusargs("NO_OFFSET_WRITE")) check_starts(1, taken, old_phase[1], "TX_OFFSET");
    run_bfs(30);

    // Off-schedule pulse, every port jumps
    env.wait_cycles(env.rng.range(0, BF_CYCLES - 1));
    if (!$test$plusargs("NO_RESYNC")) begin
      foreach (old_phase[p]) old_phase[p] = start_phase(p);
      env.timing.pulse_now(start_rfn + 12'd7);
      env.wait_cycles(2);
      taken = longint'(env.timing.lock_cycle);
      hfh_log::info($sformatf("resynchronizing pulse in cycle %0d", taken));
    end
    run_bfs(20);
    check_lost("after the resynchronization");
    if (!$test$plusargs("NO_RESYNC"))
      for (int p = 0; p < NUM_PORTS; p++) check_starts(p, taken, old_phase[p], "resynchronization");
    run_bfs(40);
    feeding = 1'b0;
    bfs = 60;
    finish_traffic();
    ul.stop_and_drain();
    if (dl.timing.jumps != int'(!$test$plusargs("NO_RESYNC")))
      dl.model.error($sformatf("%0d time jumps seen", dl.timing.jumps));
  endtask
endclass
