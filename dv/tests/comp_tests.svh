// Model self-check alone
class comp_model_test extends comp_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    check_ul = 1'b0;
    check_dl = 1'b0;
  endfunction

  virtual task comp_body();
    hfh_bytes_t data;
    hfh_bytes_t container;
    hfh_bytes_t back;
    hfh_rng rng = new(env.seed, 700);

    // Compressing what the decompressor returns gives the same samples back
    // for every width and mantissa
    for (int unsigned width = 8; width <= 20; width++)
      for (int unsigned mantissa = 8; mantissa <= 16; mantissa++) begin
        int unsigned samples = rng.range(1, 40);
        hfh_bfp_model::random_message(rng, samples, samples, width, mantissa, 1'b0, data);
        hfh_bfp_model::decompress(data, samples, width, mantissa, container);
        hfh_bfp_model::compress(container, samples, width, mantissa, data);
        hfh_bfp_model::decompress(data, samples, width, mantissa, back);
        if (data.size() != hfh_bfp_model::message_bytes(samples, mantissa))
          hfh_log::error($sformatf("w %0d M %0d: %0d bytes for %0d samples", width, mantissa,
                                   data.size(), samples));
        foreach (back[b])
          if (back[b] != container[b]) begin
            hfh_log::error($sformatf("w %0d M %0d: second round trip differs at byte %0d",
                                     width, mantissa, b));
            break;
          end
      end
  endtask
endclass

// Compressed uplink flows of every block shape on two ports
class comp_ul_flows_test extends comp_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    check_dl = 1'b0;
  endfunction

  virtual task comp_body();
    ul.setup_eth();
    setup_port(0, 5);
    setup_port(1, 3, 0, 1'b1, 36);
    setup_ul_flow(0, 0, 16, 2, 1, 9);  // one short block
    setup_ul_flow(1, 0, 12, 3, 2, 8);  // one whole block
    setup_ul_flow(2, 0, 20, 5, 3, 16);  // three blocks and 4 samples
    setup_ul_flow(3, 0, 17, 4, 0, 16);  // short block as long as uncompressed
    setup_ul_flow(4, 1, 15, 7, 4, 10);  // nine blocks and 4 samples
    setup_ul_flow(5, 1, 9, 2, 3, 8);  // M one below w
    setup_ul_flow(6, 1, 10, 3, 1, 0);
    ul.setup_table(4'b0010);
    start(1'b0);
    start_shaped_port(0, 8'd20, 8'd7);
    start_shaped_port(1, 8'd149, 8'd100);
    ul.run_bfs(160);
    stop_sources();
    ul.stop_and_drain();
  endtask
endclass

// Compressed downlink flows, reordered, with late, early and lost messages
class comp_dl_flows_test extends comp_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    check_ul = 1'b0;
  endfunction

  virtual task comp_body();
    ul.setup_eth();
    setup_port(0, 5, 87 * longint'(env.rng.range(0, 30)) + longint'(env.rng.range(0, 86)));
    setup_port(1, 2, 87 * longint'(env.rng.range(0, 30)), 1'b0);
    set_dl_flow(0, 0, 16, 2, 0, 9);
    set_dl_flow(1, 0, 12, 3, 2, 8);
    set_dl_flow(2, 0, 20, 5, 3, 16);
    set_dl_flow(3, 0, 17, 4, 1, 16);
    set_dl_flow(4, 1, 15, 2, 4, 10);
    set_dl_flow(5, 1, 9, 3, 1, 8);
    for (int flow = 0; flow < 4; flow++) down.add_entry(0, flow);
    down.place_flexible(1, '{4, 5});
    dl.model.compressed_dirty = 1'b1;
    down.traffic.lead_min = 4 * BF_CYCLES;
    down.traffic.lead_max = 100 * BF_CYCLES;
    down.traffic.pack_messages = 4;
    lost_percent = 10;
    late_percent = 5;
    early_percent = 4;
    start();
    down.traffic.use_enabled_flows();
    dl_traffic_ahead(down.bfs);
    down.finish_traffic();
  endtask
endclass

// Compressed and uncompressed flows on one port in both directions
class comp_mixed_test extends comp_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task comp_body();
    ul.setup_eth(1'b1);
    env.cfg.eth.rx_vlan_check = 1'b1;
    env.regs.write_eth();
    setup_port(0, 7, 87 * 12 + 40, 1'b0);
    setup_ul_flow(0, 0, 16, 4, 1, 9);
    setup_ul_flow(1, 0, 12, 3, 2, 0);
    setup_ul_flow(2, 0, 14, 6, 3, 13);
    setup_ul_flow(3, 0, 20, 1, 0, 0);
    setup_ul_flow(4, 0, 9, 12, 0, 8);
    ul.setup_table(4'b0001);
    set_dl_flow(0, 0, 16, 4, 1, 9, 64);
    set_dl_flow(1, 0, 12, 3, 2, 0, 64);
    set_dl_flow(2, 0, 14, 6, 3, 13, 64);
    set_dl_flow(3, 0, 20, 1, 0, 0, 64);
    set_dl_flow(4, 0, 9, 12, 0, 8, 64);
    down.place_flexible(0, '{0, 1, 2, 3, 4});
    lost_percent = 5;
    start();
    start_shaped_port(0, 8'd60, 8'd0);
    down.traffic.use_enabled_flows();
    dl_traffic_ahead(down.bfs);
    down.finish_traffic();
    stop_sources();
    ul.stop_and_drain();
  endtask
endclass

// Flows change format while disabled, and an uplink table switch moves them
class comp_format_switch_test extends comp_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  // Disable with every other field unchanged
  task automatic disable_ul(int unsigned flow);
    env.cfg.ul_flow[flow].enable = 1'b0;
    write_ul_flow(flow);
    env.ul_model.flow_disabled(flow);
  endtask

  virtual task comp_body();
    hfh_table next_table;
    bit refused;
    bit [31:0] status;
    longint at;

    ul.setup_eth();
    setup_port(0, 4, 87 * 20);
    setup_ul_flow(0, 0, 16, 2, 1, 9);
    setup_ul_flow(1, 0, 12, 4, 0, 0);
    setup_ul_flow(2, 0, 10, 3, 2, 9);
    ul.setup_table(4'b0000);
    set_dl_flow(0, 0, 16, 2, 1, 9);
    set_dl_flow(1, 0, 12, 4, 0, 0);
    for (int flow = 0; flow < 2; flow++) down.add_entry(0, flow);
    start();

    // The receive radio frame boundary comes about 150 BFs after the start
    start_shaped_port(0, 8'd149, 8'd100);
    down.traffic.use_enabled_flows();
    dl_traffic_ahead(60);
    ul.run_bfs(50);

    // Format fields are locked while a flow is enabled, and MANTISSA has a range
    begin
      hfh_ul_flow_cfg_t flow = env.cfg.ul_flow[0];
      hfh_dl_flow_cfg_t other = env.cfg.dl_flow[0];
      env.regs.write(HFH_UL_FLOW(0), flow_word(1'b1, !flow.compressed, 0, flow.width, flow.n_log2,
                                               flow.samples, flow.compressed ? 0 : 9), 1'b1);
      env.regs.write(HFH_UL_FLOW(0), flow_word(1'b1, flow.compressed, 0, flow.width, flow.n_log2,
                                               flow.samples, 12), 1'b1);
      other.compressed = !other.compressed;
      other.mantissa = other.compressed ? 5'd9 : 5'd0;
      env.regs.write(HFH_DL_FLOW(0), dl_flow_word(other), 1'b1);
      env.regs.write(HFH_UL_FLOW(20), flow_word(1'b0, 1'b1, 0, 12, 0, 2, 17), 1'b1);
      env.regs.write(HFH_UL_FLOW(20), flow_word(1'b0, 1'b1, 0, 12, 0, 2, 7), 1'b1);
      env.regs.write(HFH_DL_FLOW(20), flow_word(1'b0, 1'b1, 0, 12, 0, 2, 17), 1'b1);
      env.regs.read(HFH_UL_FLOW(0), status);
      if (status != flow_word(1'b1, flow.compressed, 0, flow.width, flow.n_log2, flow.samples,
                              flow.mantissa))
        hfh_log::error($sformatf("UL_FLOW 0 reads 0x%08x after refused writes", status));
    end

    // Uplink flows 0 and 1 swap formats, flow 1 moves first in a new copy
    disable_ul(0);
    disable_ul(1);
    ul.run_bfs(2);
    env.cfg.ul_flow[0].compressed = 1'b0;
    env.cfg.ul_flow[0].enable = 1'b1;
    write_ul_flow(0);
    setup_ul_flow(1, 0, 12, 4, 0, 11);
    next_table = env.regs.ul_inactive_table();
    next_table.clear();
    next_table.packed_port[0] = 1'b1;
    next_table.add(0, 1);
    next_table.add(0, 2);
    next_table.add(0, 0);
    env.regs.ul_switch(refused);
    if (refused) hfh_log::error("uplink table switch refused");

    // Downlink flows 0 and 1 swap formats with new rings
    quiet_link();
    dl.driver.flush();
    at = env.cycle + 2;
    dl.model.flow_disabled(0, at);
    disable_dl_flow(0);
    at = env.cycle + 2;
    dl.model.flow_disabled(1, at);
    disable_dl_flow(1);
    set_dl_flow(0, 0, 16, 2, 1, 0);
    set_dl_flow(1, 0, 12, 4, 0, 11);
    for (int flow = 0; flow < 2; flow++) begin
      at = env.cycle;
      write_dl_flow(flow);
      dl.model.flows[flow].compressed = env.cfg.dl_flow[flow].compressed;
      dl.model.flows[flow].mantissa = int'(env.cfg.dl_flow[flow].mantissa);
      dl.model.flows[flow].slot_bytes = int'(env.cfg.dl_flow[flow].slot_bytes);
      dl.model.flows[flow].map_base = int'(env.cfg.dl_flow[flow].map_base);
      dl.model.flows[flow].map_size = int'(env.cfg.dl_flow[flow].map_size);
      dl.model.flow_enabled(flow, at);
    end
    dl.driver.hold = 1'b0;
    down.traffic.use_enabled_flows();
    dl_traffic_ahead(200);

    // The uplink port flips at its next radio frame boundary
    ul.run_bfs(160);
    env.regs.read(HFH_TABLE_STATUS, status);
    if ((status & HFH_TABLE_STATUS_UL_BUSY_MASK) != 0 ||
        (status & HFH_TABLE_STATUS_UL_DONE_MASK) == 0)
      hfh_log::error($sformatf("uplink switch not done, TABLE_STATUS 0x%08x", status));
    if (env.ul_model.flips[0] != 2)
      hfh_log::error($sformatf("model saw %0d flips on port 0", env.ul_model.flips[0]));
    down.bfs = 260;
    down.finish_traffic();
    stop_sources();
    ul.stop_and_drain();
  endtask
endclass

// Uplink reset inside a frame with compressed flows, then an access in the
// first cycle after it ends
class comp_ul_reset_test extends comp_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    check_dl = 1'b0;
  endfunction

  virtual task comp_body();
    bit [31:0] value;
    int unsigned frames;
    longint unsigned window;

    ul.setup_eth();
    setup_port(0, 7);
    setup_port(1, 3, 0, 1'b1, 36);
    setup_ul_flow(0, 0, 16, 8, 2, 9);
    setup_ul_flow(1, 0, 12, 10, 1, 10);
    setup_ul_flow(2, 0, 18, 5, 3, 0);
    setup_ul_flow(3, 1, 15, 9, 4, 12);
    setup_ul_flow(4, 1, 9, 6, 0, 8);
    ul.setup_table(4'b0010);
    start(1'b0);
    start_shaped_port(0, 8'd60, 8'd40);
    start_shaped_port(1, 8'd60, 8'd41);
    ul.run_bfs(40);

    while (!env.mac_tx.in_frame()) env.wait_cycles(1);
    frames = env.mac_tx.frames;
    env.regs.ul_reset_set();
    env.regs.ul_reset_wait_cleared();
    if (env.mac_tx.in_frame() || env.mac_tx.frames == frames)
      hfh_log::error("frame in progress at the uplink reset did not end");
    frames = env.mac_tx.frames;
    ul.run_bfs(10);
    if (env.mac_tx.frames != frames || env.mac_tx.in_frame())
      hfh_log::error("uplink stream active while UL_RESET holds it clear");

    // Release so that port 0 starts a BF in the cycle after, then read
    window = sources[0].window_start;
    while (window < env.cycle + 8) window += BF_CYCLES;
    env.wait_until(window - 3);
    #2;
    env.regs.ul_reset_release();
    env.regs.read(HFH_STATUS, value);
    if ((value & HFH_STATUS_UL_CLEARED_MASK) != 0)
      hfh_log::error("UL_CLEARED still set after the uplink reset was released");
    ul.run_bfs(60);
    stop_sources();
    ul.stop_and_drain();
  endtask
endclass

// Downlink reset inside a frame of compressed messages
class comp_dl_reset_test extends comp_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    check_ul = 1'b0;
  endfunction

  virtual task comp_body();
    longint set_at;
    longint release_at;
    bit [31:0] value;
    dl_frame cut;

    ul.setup_eth();
    setup_port(0, 3, 300);
    setup_port(1, 2, 2000);
    set_dl_flow(0, 0, 16, 2, 0, 9);
    set_dl_flow(1, 0, 10, 4, 2, 0, 32);
    set_dl_flow(2, 1, 12, 3, 1, 8);
    set_dl_flow(3, 1, 12, 2, 3, 11);
    down.add_entry(0, 0);
    down.add_entry(0, 1);
    down.add_entry(1, 2);
    down.add_entry(1, 3);
    down.traffic.lead_min = 3 * BF_CYCLES;
    down.traffic.lead_max = 12 * BF_CYCLES;
    down.traffic.pack_messages = 8;
    start();
    down.traffic.use_enabled_flows();
    dl_traffic_ahead(120);
    down.run_bfs(40);

    // A long frame of compressed messages is cut by the reset
    begin
      dl_message messages[$];
      longint a = down.port_bf(0) + 30;
      for (int i = 0; i < 30; i++) messages.push_back(dl.model.new_message(0, a + i, 1000 + i));
      cut = down.frame_of(messages, env.cycle);
      dl.driver.push(cut);
    end
    while (!(dl.driver.current == cut && dl.driver.beat_index > 2)) env.wait_cycles(1);
    dl.driver.gap_percent = 100;
    dl.driver.hold = 1'b1;
    set_at = env.cycle + 2;
    dl.model.downlink_reset_set(set_at);
    env.regs.write_ctrl(env.regs.ctrl | HFH_CTRL_DL_RESET_MASK);
    dl.driver.gap_percent = 0;
    down.run_bfs(6);
    dl.read(HFH_FREE_PAGES, value);
    if ((value & HFH_FREE_PAGES_COUNT_MASK) != dl.pool_pages)
      dl.model.error($sformatf("%0d pages free during the downlink reset, pool is %0d",
                               value & HFH_FREE_PAGES_COUNT_MASK, dl.pool_pages));
    if (env.vif.hfh_mac_rx_tready !== 1'b0) dl.model.error("tready high during the downlink reset");

    dl.driver.flush();
    if (dl.driver.current == cut) dl.model.drop_frame(cut);
    else dl.model.error("frame finished although the reset fell inside it");
    release_at = env.cycle + 2;
    dl.model.downlink_reset_release(release_at);
    env.regs.write_ctrl(env.regs.ctrl & ~HFH_CTRL_DL_RESET_MASK);
    dl.driver.hold = 1'b0;
    env.regs.check_id();
    dl_traffic_ahead(100);
    down.bfs = 140;
    down.finish_traffic();
  endtask
endclass

// rst_n in mid-traffic in both directions, then everything again
class comp_rst_n_test extends comp_base_test;
  longint traffic_end;  // playout begin that the downlink traffic reaches
  int wait_bfs = 2_000;  // for both directions in flight together
  int stall_bfs = 20;  // a direction that moves nothing for this long has stopped

  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  // The port is enabled last, because a port in sync flips its uplink table
  // only at its next radio frame boundary
  task automatic configure();
    ul.next_ring_page = 0;
    down.next_map = 0;
    ul.setup_eth();
    setup_port(0, 5, 87 * 10, 1'b1, 24, 1'b0);
    setup_ul_flow(0, 0, 16, 4, 1, 9);
    setup_ul_flow(1, 0, 12, 3, 0, 0);
    setup_ul_flow(2, 0, 20, 2, 2, 14);
    ul.setup_table(4'b0000);
    set_dl_flow(0, 0, 16, 4, 1, 9);
    set_dl_flow(1, 0, 12, 3, 0, 0);
    set_dl_flow(2, 0, 20, 2, 2, 14);
    for (int flow = 0; flow < 3; flow++) down.add_entry(0, flow);
    ul.enable_port(0);
  endtask

  virtual task comp_body();
    configure();
    start();
    start_shaped_port(0, 8'd10, 8'd0);
    down.traffic.use_enabled_flows();
    more_traffic(150);
    down.run_bfs(50);
    wait_both_in_flight();

    // The CPRI link keeps running through the reset. The first BF after the
    // port enable may arrive cut, so its discontinuity count is left open.
    dl.driver.flush();
    ul.expected_sequence[0] = -1;
    env.reset_dut(8, 1'b1);
    dl.model.clear();
    foreach (dl.monitors[p]) dl.monitors[p].check_from = -1;
    env.regs.wait_pool_ready();
    for (int f = 0; f < NUM_FLOWS; f++) down.traffic.next_seq[f] = 0;
    configure();
    start(1'b1, 1'b0);
    down.traffic.use_enabled_flows();
    dl_traffic_ahead(100);
    down.bfs = 140;
    down.finish_traffic();
    stop_sources();
    ul.stop_and_drain();
  endtask

  // Downlink traffic for count more BFs of playout, from where the last ended
  function void more_traffic(int count);
    longint soonest = env.cycle + down.traffic.lead_max + 4 * BF_CYCLES;
    longint from_cycle = traffic_end > soonest ? traffic_end : soonest;
    traffic_end = from_cycle + longint'(count) * BF_CYCLES;
    dl_traffic(from_cycle, traffic_end);
  endfunction

  // When both directions are in flight together depends on how their frames
  // fall, so the downlink traffic is topped up until it happens. Each
  // direction must keep moving meanwhile, and the wait is bounded.
  task automatic wait_both_in_flight();
    longint since = env.cycle;
    longint ul_bytes = longint'(env.mac_tx.bytes);
    longint dl_beats = dl.driver.beats_sent;
    longint ul_moved = env.cycle;
    longint dl_moved = env.cycle;
    while (!(env.mac_tx.in_frame() && dl.driver.current != null && dl.driver.beat_index > 0)) begin
      if (traffic_end - longint'(env.cycle) < down.traffic.lead_max + 8 * BF_CYCLES) more_traffic(50);
      if (longint'(env.mac_tx.bytes) != ul_bytes) begin
        ul_bytes = longint'(env.mac_tx.bytes);
        ul_moved = env.cycle;
      end
      if (dl.driver.beats_sent != dl_beats ||
          !(dl.driver.current != null || (dl.driver.pending.size() > 0 &&
                                           dl.driver.pending[0].due_cycle <= longint'(env.cycle)))) begin
        dl_beats = dl.driver.beats_sent;
        dl_moved = env.cycle;
      end
      if (env.cycle - ul_moved > stall_bfs * BF_CYCLES) begin
        hfh_log::error($sformatf("uplink sent nothing from cycle %0d on, while waiting for frames in flight both ways",
                                 ul_moved));
        return;
      end
      if (env.cycle - dl_moved > stall_bfs * BF_CYCLES) begin
        hfh_log::error($sformatf("downlink took no beat of a due frame from cycle %0d on, while waiting for frames in flight both ways",
                                 dl_moved));
        return;
      end
      if (env.cycle - since > wait_bfs * BF_CYCLES) begin
        hfh_log::error($sformatf("no uplink and downlink frames in flight together within %0d BFs",
                                 wait_bfs));
        return;
      end
      env.wait_cycles(1);
    end
    hfh_log::info($sformatf("frames in flight both ways after %0d cycles of waiting",
                            env.cycle - since));
  endtask
endclass

// Downlink table switch that moves flows while one changes format and a new
// compressed flow joins. The port's radio frame boundary comes 150 BFs after
// the lock, and the new copy plays from the radio frame after it.
class comp_dl_switch_test extends comp_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    check_ul = 1'b0;
    env.cycle_limit = 5_000_000;
  endfunction

  // Model flow format as written
  function void model_flow(int flow);
    hfh_dl_flow_cfg_t value = env.cfg.dl_flow[flow];
    dl.model.flows[flow].port = int'(value.port);
    dl.model.flows[flow].width = int'(value.width);
    dl.model.flows[flow].samples = int'(value.samples);
    dl.model.flows[flow].n_log2 = int'(value.n_log2);
    dl.model.flows[flow].compressed = value.compressed;
    dl.model.flows[flow].mantissa = int'(value.mantissa);
    dl.model.flows[flow].slot_bytes = int'(value.slot_bytes);
    dl.model.flows[flow].map_base = int'(value.map_base);
    dl.model.flows[flow].map_size = int'(value.map_size);
    dl.model.flows[flow].seq_window = int'(value.seq_window);
  endfunction

  virtual task comp_body();
    int copy;
    int next_copy;
    longint at;
    longint flip;
    longint boundary;
    bit [31:0] status;

    ul.setup_eth();
    setup_port(0, 4, 150 * BF_CYCLES);
    set_dl_flow(0, 0, 16, 2, 1, 9);
    set_dl_flow(1, 0, 12, 4, 0, 0);
    down.add_entry(0, 0);
    down.add_entry(0, 1);
    start();
    flip = dl.time_base.port_start(0, dl_abs_bf(start_rfn, 0, 0));
    boundary = dl.time_base.port_start(0, dl_abs_bf(start_rfn + 1, 0, 0));
    down.traffic.use_enabled_flows();
    dl_traffic_ahead(40);
    down.run_bfs(20);

    // Flow 0 goes uncompressed and flow 2 joins, compressed, before the flip
    quiet_link();
    dl.driver.flush();
    at = env.cycle + 2;
    dl.model.flow_disabled(0, at);
    disable_dl_flow(0);
    set_dl_flow(0, 0, 16, 2, 1, 0);
    at = env.cycle;
    write_dl_flow(0);
    model_flow(0);
    dl.model.flow_enabled(0, at);
    set_dl_flow(2, 0, 12, 3, 2, 11);
    write_dl_flow(2);
    model_flow(2);
    dl.model.flows[2].enable = 1'b1;
    dl.driver.hold = 1'b0;
    next_copy = 1 - dl.table_copy;
    env.cfg.dl_table[next_copy].clear();
    env.cfg.dl_table[next_copy].packed_port[0] = 1'b1;
    env.cfg.dl_table[next_copy].add(0, 2);
    env.cfg.dl_table[next_copy].add(0, 1);
    env.cfg.dl_table[next_copy].add(0, 0);
    if (env.cycle + 400 > flip) hfh_log::error("test too slow, the switch misses the first flip");
    dl.switch_table(copy);
    if (copy != next_copy) hfh_log::error($sformatf("switch wrote copy %0d", copy));
    env.regs.read(HFH_TABLE_STATUS, status);
    if ((status & HFH_TABLE_STATUS_DL_PORT_PENDING_MASK) == 0)
      hfh_log::error($sformatf("no downlink copy pending after the flip, TABLE_STATUS 0x%08x",
                               status));

    // Traffic up to the flip on the old placement, then across the radio
    // frame boundary where the new placement starts
    dl_traffic_ahead(60);
    down.traffic.flows = '{0, 1};
    dl_traffic(boundary - 120 * BF_CYCLES, boundary + 100 * BF_CYCLES);
    down.traffic.flows = '{2};
    dl_traffic(boundary - 2 * BF_CYCLES, boundary + 100 * BF_CYCLES);

    // Copy B plays from the first BF of the next radio frame, which the
    // playout begins two BFs ahead
    env.wait_until(longint'(boundary) + 1);
    dl.model.load(env.cfg, next_copy);
    dl.model.start_lost(2, boundary - 2 * BF_CYCLES - dl.model.begin_cycles - 8,
                        boundary - 2 * BF_CYCLES + 8);
    down.run_bfs(4);
    env.regs.read(HFH_TABLE_STATUS, status);
    if ((status & HFH_TABLE_STATUS_DL_PORT_PENDING_MASK) != 0 ||
        (status & HFH_TABLE_STATUS_DL_DONE_MASK) == 0)
      hfh_log::error($sformatf("downlink copy pending after the next boundary, TABLE_STATUS 0x%08x",
                               status));
    down.traffic.flows = '{0, 1, 2};
    down.bfs = 200;
    down.finish_traffic();
  endtask
endclass

// Compressed flows on ports with control words of 8, 16 and 128 bits
// (options 1, 2 and 8) at once, in both directions
class comp_options_test extends comp_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  task automatic setup_both(int unsigned flow, int unsigned port, int unsigned width,
                            int unsigned samples, int unsigned n_log2, int unsigned mantissa);
    setup_ul_flow(flow, port, width, samples, n_log2, mantissa);
    set_dl_flow(flow, port, width, samples, n_log2, mantissa, 64);
  endtask

  virtual task comp_body();
    ul.setup_eth();
    setup_port(0, 1, 87 * longint'(env.rng.range(0, 30)) + longint'(env.rng.range(0, 86)), 1'b1,
               32);
    setup_port(1, 2, 87 * longint'(env.rng.range(0, 30)), 1'b0, 32);
    setup_port(2, 8, 87 * longint'(env.rng.range(0, 30)) + longint'(env.rng.range(0, 86)));

    // Option 1, 108 of 120 IQ bits
    setup_both(0, 0, 15, 2, 3, 12);  // a whole block and 4 samples
    setup_both(1, 0, 12, 2, 2, 10);  // one short block

    // Option 2, 224 of 240 IQ bits
    setup_both(2, 1, 16, 4, 1, 9);
    setup_both(3, 1, 20, 2, 0, 16);  // short block one byte below uncompressed
    setup_both(4, 1, 8, 1, 4, 0);

    // Option 8, 1,602 of 2,400 IQ bits
    setup_both(5, 2, 17, 5, 3, 16);
    setup_both(6, 2, 14, 12, 2, 8);  // whole blocks per BF
    setup_both(7, 2, 18, 24, 0, 13);
    setup_both(8, 2, 10, 8, 4, 9);  // ten blocks and 8 samples, 299 bytes
    setup_both(9, 2, 12, 3, 1, 0);
    ul.setup_table(4'b0010);

    for (int flow = 0; flow < 2; flow++) down.add_entry(0, flow);
    down.place_flexible(1, '{2, 3, 4});
    for (int flow = 5; flow < 10; flow++) down.add_entry(2, flow);
    dl.model.compressed_dirty = 1'b1;
    lost_percent = 5;
    start();
    start_shaped_port(0, 8'd20, 8'd7);
    start_shaped_port(1, 8'd149, 8'd100);
    start_shaped_port(2, 8'd75, 8'd240);
    down.traffic.use_enabled_flows();
    dl_traffic_ahead(down.bfs);
    down.finish_traffic();
    stop_sources();
    ul.stop_and_drain();
  endtask
endclass
