// Shared setup of the reset and renumbering tests: two ports, four flows
class dl_reset_base_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  function void setup();
    next_ring_page = 0;
    next_map = 0;
    set_eth();
    set_port(0, 3, 300);
    set_port(1, 2, 2000);
    set_flow(0, 0, 16, 2, 0);
    set_flow(1, 0, 10, 4, 2, 0, 32);
    set_flow(2, 1, 12, 3, 1);
    set_flow(3, 1, 8, 2, 3);
    add_entry(0, 0);
    add_entry(0, 1);
    add_entry(1, 2);
    add_entry(1, 3);
  endfunction

  // Wait until a frame is on the stream with beats on either side
  task automatic wait_mid_frame();
    while (!(dl.driver.current != null && dl.driver.beat_index > 0 &&
             dl.driver.beat_index < dl.driver.current.beats() - 2)) begin
      env.wait_cycles(1);
    end
  endtask

  // Nothing in flight around a register write that the parser may race
  task automatic quiet_link();
    dl.driver.hold = 1'b1;
    while (dl.driver.current != null) env.wait_cycles(1);
    env.wait_cycles(400);
  endtask
endclass

// Downlink reset in the middle of a frame, then an access on every port in
// the first cycle after it ends
class dl_dl_reset_test extends dl_reset_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    longint set_at;
    longint release_at;
    bit [31:0] value;
    dl_frame cut;
    setup();
    traffic.lead_min = 3 * BF_CYCLES;
    traffic.lead_max = 12 * BF_CYCLES;
    traffic.pack_messages = 8;
    start();
    traffic.use_enabled_flows();
    standard_traffic(120);
    run_bfs(40);

    // Reset with a long frame half sent, its remaining beats held back
    begin
      dl_message messages[$];
      longint a = port_bf(0) + 30;
      for (int i = 0; i < 30; i++) messages.push_back(dl.model.new_message(0, a + i, 1000 + i));
      cut = frame_of(messages, env.cycle);
      dl.driver.push(cut);
    end
    while (!(dl.driver.current == cut && dl.driver.beat_index > 2)) env.wait_cycles(1);
    dl.driver.gap_percent = 100;
    dl.driver.hold = 1'b1;
    set_at = env.cycle + 2;
    dl.model.downlink_reset_set(set_at);
    env.regs.write_ctrl(env.regs.ctrl | HFH_CTRL_DL_RESET_MASK);
    dl.driver.gap_percent = 0;
    run_bfs(6);
    dl.read(HFH_FREE_PAGES, value);
    if ((value & HFH_FREE_PAGES_COUNT_MASK) != dl.pool_pages)
      dl.model.error($sformatf("%0d pages free during the downlink reset, pool is %0d",
                               value & HFH_FREE_PAGES_COUNT_MASK, dl.pool_pages));
    if (env.vif.hfh_mac_rx_tready !== 1'b0) dl.model.error("tready high during the downlink reset");

    // Release, with the cut frame's remaining beats and a new frame waiting
    dl.driver.flush();
    if (dl.driver.current == cut) dl.model.drop_frame(cut);
    else dl.model.error("frame finished although the reset fell inside it");
    release_at = env.cycle + 2;
    dl.model.downlink_reset_release(release_at);
    env.regs.write_ctrl(env.regs.ctrl & ~HFH_CTRL_DL_RESET_MASK);
    dl.driver.hold = 1'b0;
    env.regs.check_id();
    standard_traffic(100);
    bfs = 140;
    finish_traffic();
  endtask
endclass

// rst_n in mid-traffic, then the same traffic again
class dl_rst_n_test extends dl_reset_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bit [31:0] value;
    longint busy_until;
    longint first_accept;
    dl_frame early_frame;
    setup();
    start();
    traffic.use_enabled_flows();
    standard_traffic(150);
    run_bfs(50);
    wait_mid_frame();

    // A frame waits on the stream through the reset, for a flow that the
    // reset disables
    dl.driver.flush();
    early_frame = dl.model.new_frame();
    early_frame.destination = 48'h0;
    early_frame.add(dl.model.new_message(0, 1000, 0));
    early_frame.due_cycle = 0;
    dl.driver.push(early_frame);
    env.reset_dut();
    dl.model.clear();
    foreach (dl.monitors[p]) dl.monitors[p].check_from = -1;
    dl.model.load(env.cfg, 0);
    busy_until = env.cycle;
    do begin
      dl.read(HFH_STATUS, value);
      if (value & HFH_STATUS_POOL_BUSY_MASK) busy_until = env.cycle;
    end while (value & HFH_STATUS_POOL_BUSY_MASK);
    first_accept = early_frame.first_cycle;
    if (first_accept >= 0 && first_accept <= busy_until)
      dl.model.error($sformatf("frame accepted in cycle %0d while the pool was busy until %0d",
                               first_accept, busy_until));

    // Everything again from the reset state
    for (int f = 0; f < NUM_FLOWS; f++) traffic.next_seq[f] = 0;
    setup();
    start();
    traffic.use_enabled_flows();
    standard_traffic(100);
    bfs = 140;
    finish_traffic();
  endtask
endclass

// A port offset written, or local time resynchronized, under traffic
class dl_renumber_test extends dl_reset_base_test;
  bit resync;

  function new(hfh_env env, string name, bit resync);
    super.new(env, name);
    this.resync = resync;
  endfunction

  virtual task body();
    longint at;
    setup();
    start();
    traffic.use_enabled_flows();
    standard_traffic(100);
    run_bfs(50);
    quiet_link();
    if (resync) begin
      // Off-schedule pulse, every port jumps
      env.timing.pulse_now(start_rfn + 12'd7);
      env.wait_cycles(2);
    end else begin
      // Port 1 falls back 37 BFs and 5 cycles
      at = env.cycle + 2;
      dl.model.renumber(1, at);
      env.cfg.port[1].tx_offset += TX_OFFSET_W'(37 * BF_CYCLES + 5);
      dl.time_base.tx_offset[1] = longint'(env.cfg.port[1].tx_offset);
      dl.model.ports[1].tx_offset = dl.time_base.tx_offset[1];
      env.regs.write(HFH_TX_OFFSET(1), 32'(env.cfg.port[1].tx_offset));
    end

    // Frames wait until the stored messages have gone
    run_bfs(4);
    dl.driver.hold = 1'b0;
    standard_traffic(100);
    bfs = 140;
    finish_traffic();
    if (dl.timing.jumps != int'(resync))
      dl.model.error($sformatf("%0d time jumps seen", dl.timing.jumps));
  endtask
endclass

// A flow disabled and enabled again with a new ring under traffic
class dl_flow_reenable_test extends dl_reset_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    longint at;
    hfh_dl_flow_cfg_t flow;
    setup();
    start();
    traffic.use_enabled_flows();
    standard_traffic(240);
    run_bfs(60);

    // Disable flow 1 with messages stored ahead
    quiet_link();
    at = env.cycle + 2;
    dl.model.flow_disabled(1, at);
    dl.disable_flow(1);
    dl.driver.hold = 1'b0;
    run_bfs(20);

    // New ring, enabled again while its old messages are still due
    quiet_link();
    env.cfg.dl_flow[1].map_base = MAP_W'(next_map);
    next_map += int'(env.cfg.dl_flow[1].map_size);
    env.cfg.dl_flow[1].enable = 1'b1;
    dl.model.flows[1].map_base = int'(env.cfg.dl_flow[1].map_base);
    at = env.cycle;
    dl.write_flow(1);
    dl.model.flow_enabled(1, at);
    dl.driver.hold = 1'b0;
    bfs = 260;
    finish_traffic();
  endtask
endclass
