// MAC stalled until the rings overrun, then a sync loss inside a message.
// Sequence numbers must continue without a skip and no stale data may leave.
class ul_overrun_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    expect_overrun = 1'b1;
    expect_no_deadline = 1'b0;
  endfunction

  virtual task body();
    longint unsigned stall_start;
    longint unsigned stall_end;
    bit [31:0] value;
    int unsigned overruns;

    setup_eth();
    setup_port(0, 5);
    setup_port(1, 3);
    setup_flows(0, 0, 4, 15, 8, 2);
    setup_flows(1, 8, 3, 10, 6, 3);
    setup_table(4'b0001);
    start_timing();
    start_port(0, 8'd30, 8'd40);
    start_port(1, 8'd30, 8'd77);
    run_bfs(30);

    // Stall longer than the rings hold
    stall_start = env.cycle;
    stall_end = stall_start + 150 * BF_CYCLES;
    env.ul_model.relax(stall_start > 24 * BF_CYCLES ? stall_start - 24 * BF_CYCLES : 0,
                       stall_end + 24 * BF_CYCLES);
    env.mac_tx.hold = 1'b1;
    env.wait_until(stall_end);
    env.mac_tx.hold = 1'b0;
    run_bfs(30);

    // Sync falls in the middle of a port 1 message
    env.pcs_rx[1].lose_sync(env.cycle + 4 * BF_CYCLES + 40, 3 * BF_CYCLES);
    expected_sync_loss[1] = 1;
    expected_sequence[1] = -1;
    run_bfs(40);
    stop_and_drain();

    overruns = 0;
    for (int unsigned port = 0; port < 2; port++) begin
      env.regs.read_global_counter(HFH_GCNT_PORT0_UL_OVERRUN + port, value);
      overruns += value;
    end
    if (overruns == 0) hfh_log::error("MAC stall did not overrun any ring");
  endtask
endclass

// Uplink reset while a frame is on the stream, and traffic again afterwards
class ul_reset_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned next_flow;
    bit [31:0] value;
    int unsigned frames;
    longint unsigned window;

    setup_eth();
    setup_port(0, 7);
    setup_port(1, 9);
    setup_port(2, 2);
    setup_port(3, 10);
    next_flow = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      setup_random_flows(port, next_flow, 4, 3, next_flow);
    setup_table(4'b0101);
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd60, X_W'(env.rng.range(0, 255)), 0, BEATS_BACK_TO_BACK);
    run_bfs(40);

    // Reset lands inside a frame, which must still end with tlast
    while (!env.mac_tx.in_frame()) env.wait_cycles(1);
    frames = env.mac_tx.frames;
    env.regs.ul_reset_set();
    env.regs.ul_reset_wait_cleared();
    if (env.mac_tx.in_frame() || env.mac_tx.frames == frames)
      hfh_log::error("frame in progress at the uplink reset did not end");
    frames = env.mac_tx.frames;
    run_bfs(10);
    if (env.mac_tx.frames != frames || env.mac_tx.in_frame())
      hfh_log::error("uplink stream active while UL_RESET holds it clear");

    // The releasing write takes effect at the end of its first access cycle,
    // two cycles after the call, so every port starts a BF in the next cycle.
    // The register port is read right after the write.
    window = env.pcs_rx[0].window_start;
    while (window < env.cycle + 8) window += BF_CYCLES;
    env.wait_until(window - 3);
    #2;
    env.regs.ul_reset_release();
    env.regs.read(HFH_STATUS, value);
    if ((value & HFH_STATUS_UL_CLEARED_MASK) != 0)
      hfh_log::error("UL_CLEARED still set after the uplink reset was released");
    run_bfs(60);
    stop_and_drain();
  endtask
endclass

// rst_n in mid-traffic, then the same configuration again
class ul_rst_n_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  // Ports last: a port that is enabled and in sync would only flip its table
  // at its next radio frame boundary.
  task automatic configure();
    setup_eth();
    setup_port(0, 8, 20, 1'b0);
    setup_port(2, 4, 20, 1'b0);
    setup_flows(0, 3, 6, 12, 10, 2);
    setup_flows(2, 30, 4, 9, 6, 1);
    setup_table(4'b0001);
    enable_port(0);
    enable_port(2);
  endtask

  virtual task body();
    configure();
    start_timing();
    start_port(0, 8'd100, 8'd5);
    start_port(2, 8'd100, 8'd200);
    run_bfs(30);
    while (!env.mac_tx.in_frame()) env.wait_cycles(1);

    // Everything starts again, the PCS links keep running. The first BF after a
    // port enable may arrive cut, so its discontinuity count is left open.
    next_ring_page = 0;
    expected_sequence[0] = -1;
    expected_sequence[2] = -1;
    env.reset_dut(8, 1'b1);
    env.regs.wait_pool_ready();
    configure();
    env.timing.start(env.cycle + 4, start_rfn);
    run_bfs(60);
    stop_and_drain();
  endtask
endclass

// A table switch under traffic that shifts port 0's entries while port 1
// still runs on the old copy
class ul_table_switch_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    hfh_table next_table;
    bit refused;
    bit [31:0] status;

    setup_eth();
    setup_port(0, 6);
    setup_port(1, 6);
    setup_flows(0, 0, 5, 12, 4, 2);
    setup_flows(1, 6, 5, 10, 5, 1);
    setup_flow(12, 0, 8, 4, 2);  // enabled but first without an entry
    env.cfg.ul_flow[12].enable = 1'b0;
    fill_table(env.regs.ul_inactive_table(), 2'b00);
    env.cfg.ul_flow[12].enable = 1'b1;
    env.regs.ul_table_initial();

    start_timing();
    start_port(0, 8'd149, 8'd160);
    start_port(1, 8'd149, 8'd210);
    run_bfs(20);

    // A copy with an odd flexible offset is refused and changes nothing
    next_table = env.regs.ul_inactive_table();
    next_table.clear();
    next_table.packed_port[0] = 1'b1;
    for (int unsigned flow = 0; flow < 5; flow++) next_table.add(0, flow);
    next_table.add(1, 6, 0);
    next_table.add(1, 7, 101);
    env.regs.ul_switch(refused);
    if (!refused) hfh_log::error("uplink table with an odd offset accepted");
    env.regs.read(HFH_UL_CHECK, status);
    if ((status & HFH_CHECK_RULE_MASK) != HFH_RULE_ODD_OFFSET ||
        ((status & HFH_CHECK_INDEX_MASK) >> HFH_CHECK_INDEX_SHIFT) != 6)
      hfh_log::error($sformatf("UL_CHECK 0x%08x after an odd offset in entry 6", status));
    run_bfs(4);

    // New copy: flow 12 first on port 0, flow 3 gone, port 1 reversed and flexible
    next_table = env.regs.ul_inactive_table();
    next_table.clear();
    next_table.packed_port[0] = 1'b1;
    next_table.add(0, 12);
    for (int unsigned flow = 0; flow < 5; flow++) if (flow != 3) next_table.add(0, flow);
    begin
      int unsigned flows[$];
      for (int flow = 10; flow >= 6; flow--) flows.push_back(flow);
      place_flexible(next_table, 1, flows);
    end
    env.regs.ul_switch(refused);
    if (refused) hfh_log::error("uplink table switch refused");

    // Port 1 flips after about 42 BFs, port 0 after about 92
    run_bfs(106);
    env.regs.read(HFH_TABLE_STATUS, status);
    if ((status & HFH_TABLE_STATUS_UL_BUSY_MASK) != 0 ||
        (status & HFH_TABLE_STATUS_UL_DONE_MASK) == 0)
      hfh_log::error($sformatf("switch not done on every port, TABLE_STATUS 0x%08x", status));
    if (env.ul_model.flips[0] != 2 || env.ul_model.flips[1] != 2)
      hfh_log::error($sformatf("model saw %0d and %0d flips", env.ul_model.flips[0],
                               env.ul_model.flips[1]));
    run_bfs(20);
    stop_and_drain();
  endtask
endclass

// Flows disabled and enabled again under traffic restart their sequence at 0
class ul_flow_toggle_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    setup_eth();
    setup_port(0, 7);
    setup_port(1, 3);
    setup_flows(0, 0, 5, 16, 4, 1);
    setup_flows(1, 5, 3, 12, 4, 2);
    setup_table(4'b0010);
    start_timing();
    start_port(0, 8'd70, 8'd3);
    start_port(1, 8'd70, 8'd90);
    run_bfs(30);

    env.regs.disable_ul_flow(2);
    env.regs.disable_ul_flow(6);
    run_bfs(15);
    env.cfg.ul_flow[2].enable = 1'b1;
    env.regs.write_ul_flow(2);
    run_bfs(2);
    env.cfg.ul_flow[6].enable = 1'b1;
    env.regs.write_ul_flow(6);
    run_bfs(20);

    // Off and on again inside one message
    env.regs.disable_ul_flow(0);
    env.cfg.ul_flow[0].enable = 1'b1;
    env.regs.write_ul_flow(0);
    run_bfs(20);
    stop_and_drain();
  endtask
endclass

// Uplink resets at random points of random traffic, some inside a frame, each
// followed by traffic again. The scoreboard checks every message bit for bit.
class ul_reset_random_test extends ul_mixed_ports_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned options[NUM_PORTS];
    int unsigned next_flow;
    bit [NUM_PORTS-1:0] flexible;

    pick_options(options);
    ports_used = env.rng.range(2, NUM_PORTS);
    max_n_log2 = env.rng.range(1, 4);
    setup_eth(env.rng.chance(50));
    for (int unsigned port = 0; port < ports_used; port++)
      setup_port(port, options[port], ring_least);
    next_flow = env.rng.range(0, 3);
    for (int unsigned port = 0; port < ports_used; port++)
      setup_random_flows(port, next_flow, env.rng.range(2, 8), max_n_log2, next_flow);
    flexible = NUM_PORTS'(env.rng.next());
    setup_table(flexible);
    env.mac_tx.mode = env.rng.chance(50) ? READY_RANDOM : READY_ALWAYS;
    env.mac_tx.stall_percent = env.rng.range(5, 30);
    hfh_log::info($sformatf("options %p on %0d ports, %0d flows, flexible ports %b", options,
                            ports_used, next_flow, flexible));

    start_timing();
    for (int unsigned port = 0; port < ports_used; port++)
      start_port(port, Z_W'(env.rng.range(0, Z_COUNT - 1)), X_W'(env.rng.range(0, 255)), -1,
                 env.rng.chance(50) ? BEATS_RANDOM : BEATS_BACK_TO_BACK);
    run_bfs(env.rng.range(30, 50));

    // A release inside a BF cuts that BF, and the specification leaves open
    // whether the framer counts the break, so each port may count one per reset
    foreach (expected_sequence[p]) expected_sequence[p] = -1;
    for (int round = 0; round < 3; round++) begin
      if (env.rng.chance(60)) while (!env.mac_tx.in_frame()) env.wait_cycles(1);
      else env.wait_cycles(env.rng.range(0, BF_CYCLES));
      env.regs.ul_reset_set();
      env.regs.ul_reset_wait_cleared();
      env.wait_cycles(env.rng.range(0, 3 * BF_CYCLES));
      env.regs.ul_reset_release();
      run_bfs(env.rng.range(25, 45));
    end
    stop_and_drain();
    for (int unsigned port = 0; port < ports_used; port++) begin
      bit [31:0] value;
      env.regs.read_global_counter(HFH_GCNT_PORT0_SEQUENCE + port, value);
      if (value > 3) hfh_log::error($sformatf("port %0d SEQUENCE counter %0d after 3 resets", port, value));
    end
  endtask
endclass

// DEADLINE from both sides on two option-9 ports, 16 flows each at N = 4.
// Flows 14, 15, 30 and 31 have a budget of 255 BFs and never come near it.
// The others have 6 BFs, which ordinary traffic meets, until a MAC stall of
// 45 BFs fills the staging and leaves their later messages unpicked past
// their deadline.
class ul_deadline_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    expect_no_deadline = 1'b0;
    expect_overrun = 1'b1;
  endfunction

  virtual task body();
    longint unsigned stall_start;
    int unsigned sure;
    setup_eth();
    for (int unsigned port = 0; port < 2; port++) begin
      setup_port(port, 9, 40);
      setup_flows(port, 16 * port, 14, 15, 6, 2, 6);
      setup_flows(port, 16 * port + 14, 2, 15, 6, 2, 255);
    end
    setup_table('0);
    env.ul_scoreboard.staging_bytes = 512 * AXIS_BYTES + 16 * 120 + 1536;
    start_timing();
    start_port(0, 8'd50, 8'd16);
    start_port(1, 8'd50, 8'd16);
    run_bfs(30);

    // Messages around the stall may lose their ring slots
    stall_start = env.cycle;
    // The stall can start within 40 BFs of time zero, so keep the window from wrapping
    env.ul_model.relax(stall_start > 40 * BF_CYCLES ? stall_start - 40 * BF_CYCLES : 0,
                       stall_start + 90 * BF_CYCLES);
    env.mac_tx.hold = 1'b1;
    run_bfs(45);
    env.mac_tx.hold = 1'b0;
    run_bfs(60);
    stop_and_drain();

    env.ul_scoreboard.count_late_sure();
    sure = 0;
    for (int unsigned flow = 0; flow < 32; flow++) begin
      if (flow % 16 < 14) sure += env.ul_scoreboard.late_sure[flow];
      else if (env.ul_scoreboard.late_possible[flow] != 0)
        hfh_log::error($sformatf("flow %0d came near its 255-BF deadline", flow));
    end
    hfh_log::info($sformatf("%0d messages sure to miss their deadline", sure));
    if (sure < 10)
      hfh_log::error($sformatf("only %0d messages sure to miss their deadline", sure));
  endtask
endclass

// Radio frame pulses off schedule while the uplink runs, one moving local time
// forward and one back. Deadlines follow the BFs received, so flows with a
// budget of 6 BFs still meet every deadline.
class ul_resync_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bit [31:0] value;
    setup_eth();
    setup_port(0, 5, 24);
    setup_port(1, 2, 24);
    setup_flows(0, 0, 4, 14, 3, 1, 6);
    setup_flows(1, 4, 3, 10, 2, 2, 6);
    setup_table('0);
    start_timing();
    start_port(0, 8'd3, 8'd100);
    start_port(1, 8'd90, 8'd7);
    run_bfs(40);
    env.wait_cycles(env.rng.range(0, BF_CYCLES - 1));
    env.timing.pulse_now(start_rfn + 12'd9);
    run_bfs(40);
    env.wait_cycles(env.rng.range(0, BF_CYCLES - 1));
    env.timing.pulse_now(start_rfn - 12'd3);
    run_bfs(40);
    stop_and_drain();
    env.regs.read_global_counter(HFH_GCNT_TIMING_RESYNC, value);
    if (value != env.timing.resyncs || env.timing.resyncs != 2)
      hfh_log::error($sformatf("TIMING_RESYNC counter %0d, %0d resynchronizations sent", value,
                               env.timing.resyncs));
  endtask
endclass
