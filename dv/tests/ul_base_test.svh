class ul_base_test extends hfh_base_test;
  int unsigned     next_ring_page;
  int unsigned     drain_cycles = 4_000;
  bit              expect_no_deadline = 1'b1;
  bit              check_pcap = 1'b1;
  real             latency_limit_ns;  // 0 leaves the latency unchecked
  int unsigned     expected_sync_loss[NUM_PORTS];
  int              expected_sequence[NUM_PORTS];  // -1 leaves the counter unchecked
  bit              expect_overrun;
  bit [RFN_W-1:0]  start_rfn = 12'd100;

  function new(hfh_env env, string name);
    super.new(env, name);
    foreach (expected_sequence[p]) expected_sequence[p] = 0;
  endfunction

  // CONFIGURATION
  task automatic setup_eth(bit vlan = 1'b0, int unsigned max_data_field = 1500);
    env.cfg.eth.dest_mac = 48'h02_1A_2B_3C_4D_01;
    env.cfg.eth.src_mac = 48'h02_1A_2B_3C_4D_02;
    env.cfg.eth.local_mac = 48'h02_1A_2B_3C_4D_03;
    env.cfg.eth.vlan_enable = vlan;
    env.cfg.eth.vlan_tci = 16'h6123;
    env.cfg.eth.max_data_field = FRAME_LEN_W'(max_data_field);
    env.regs.write_eth();
  endtask

  task automatic setup_port(int unsigned port, int unsigned option, int unsigned ring_least = 20,
                            bit enable = 1'b1);
    int unsigned bfs;
    bfs = hfh_reg_helper::ring_bfs(option, ring_least);
    env.regs.set_port(port, option, next_ring_page, bfs);
    env.cfg.port[port].enable = enable;
    next_ring_page += hfh_reg_helper::ring_pages(option, bfs);
    env.regs.write_port(port);
  endtask

  task automatic enable_port(int unsigned port);
    env.cfg.port[port].enable = 1'b1;
    env.regs.write_port(port);
  endtask

  task automatic setup_flow(int unsigned flow, int unsigned port, int unsigned width,
                            int unsigned samples, int unsigned n_log2, int unsigned budget = 255);
    env.regs.set_ul_flow(flow, port, width, samples, n_log2, budget);
    env.regs.write_ul_flow(flow);
  endtask

  // Packed table of the given flows in order on their own ports
  task automatic setup_packed_table(int unsigned flows[$]);
    hfh_table table_copy;
    table_copy = env.regs.ul_inactive_table();
    table_copy.clear();
    foreach (table_copy.packed_port[p]) table_copy.packed_port[p] = 1'b1;
    foreach (flows[i]) table_copy.add(env.cfg.ul_flow[flows[i]].port, flows[i]);
    env.regs.ul_table_initial();
  endtask

  // Enabled flows of every port into the inactive copy, flexible where asked
  function automatic void fill_table(hfh_table table_copy, bit [NUM_PORTS-1:0] flexible);
    table_copy.clear();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      int unsigned flows[$];
      for (int unsigned flow = 0; flow < NUM_FLOWS; flow++)
        if (env.cfg.ul_flow[flow].enable && env.cfg.ul_flow[flow].port == port)
          flows.push_back(flow);
      if (flexible[port]) begin
        place_flexible(table_copy, port, flows);
      end else begin
        table_copy.packed_port[port] = 1'b1;
        foreach (flows[i]) table_copy.add(port, flows[i]);
      end
    end
  endfunction

  task automatic setup_table(bit [NUM_PORTS-1:0] flexible);
    fill_table(env.regs.ul_inactive_table(), flexible);
    env.regs.ul_table_initial();
  endtask

  // Flows first, first+1, ... on a port, all alike
  task automatic setup_flows(int unsigned port, int unsigned first, int unsigned count,
                             int unsigned width, int unsigned samples, int unsigned n_log2,
                             int unsigned budget = 255);
    for (int unsigned flow = first; flow < first + count; flow++)
      setup_flow(flow, port, width, samples, n_log2, budget);
  endtask

  // Random flows that fit a port's IQ block, returns the next free flow number
  task automatic setup_random_flows(int unsigned port, int unsigned first, int unsigned count,
                                    int unsigned max_n_log2, output int unsigned next);
    int unsigned capacity;
    int unsigned share;
    capacity = 120 * option_mult(env.cfg.port[port].option);
    share = capacity / count;
    next = first;
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned width;
      int unsigned samples;
      width = env.rng.range(8, 20);
      if (2 * width > share) width = share / 2;
      if (width < 8) break;
      samples = env.rng.range(1, share / (2 * width));
      while (samples > 1 && data_bytes(width, samples, max_n_log2) + 12 >
             env.cfg.eth.max_data_field)
        samples--;
      setup_flow(next, port, width, samples, env.rng.range(0, max_n_log2));
      next++;
    end
  endtask

  static function int unsigned data_bytes(int unsigned width, int unsigned samples,
                                          int unsigned n_log2);
    return (2 * width * samples * (1 << n_log2) + 7) / 8;
  endfunction

  // Fill a port's IQ block with the flows' containers at random even gaps, flexible
  function automatic void place_flexible(hfh_table table_copy, int unsigned port,
                                         int unsigned flows[$]);
    int unsigned capacity;
    int unsigned used;
    int unsigned spare;
    int unsigned position;
    capacity = 120 * option_mult(env.cfg.port[port].option);
    used = 0;
    foreach (flows[i]) used += env.cfg.ul_container_bits(flows[i]);
    spare = capacity > used ? capacity - used : 0;
    position = 0;
    table_copy.packed_port[port] = 1'b0;
    foreach (flows[i]) begin
      int unsigned gap;
      gap = 2 * env.rng.range(0, spare / (2 * flows.size()));
      position += gap;
      spare -= gap;
      table_copy.add(port, flows[i], position);
      position += env.cfg.ul_container_bits(flows[i]);
    end
  endfunction

  // TRAFFIC
  task automatic start_timing();
    env.timing.start(env.cycle + 4, start_rfn);
  endtask

  // Ports start at a random phase within a BF unless told otherwise
  task automatic start_port(int unsigned port, bit [Z_W-1:0] z, bit [X_W-1:0] x,
                            int phase = -1, hfh_beat_spacing_e spacing = BEATS_RANDOM);
    longint unsigned first;
    first = env.cycle + 20 + (phase < 0 ? env.rng.range(0, BF_CYCLES - 1) : phase);
    env.pcs_rx[port].spacing = spacing;
    env.pcs_rx[port].start(env.cfg.port[port].option, first, start_rfn, z, x);
  endtask

  task automatic run_bfs(int unsigned bfs);
    env.wait_cycles(longint'(bfs) * BF_CYCLES);
  endtask

  // Stop every port and wait until the uplink stream has been quiet for a while
  task automatic stop_and_drain();
    longint unsigned quiet_since;
    foreach (env.pcs_rx[p]) env.pcs_rx[p].stop();
    env.mac_tx.hold = 1'b0;
    env.mac_tx.mode = READY_ALWAYS;
    env.wait_cycles(2 * BF_CYCLES);
    quiet_since = env.cycle;
    while (env.cycle - quiet_since < drain_cycles) begin
      env.wait_cycles(1);
      if (env.vif.hfh_mac_tx_tvalid === 1'b1 || env.mac_tx.in_frame()) quiet_since = env.cycle;
    end
    env.ul_scoreboard.drain();
  endtask

  // COUNTER READS
  // The setup phase goes out at the first falling edge after the call, so the
  // call waits 1 ps to be clear of the edge it may have woken on, and the
  // access phase then begins two cycles on. A per-flow counter returns in its
  // fourth access cycle, and any other timing leaves the access cycle unknown.
  task automatic read_flow_counter_at(int unsigned flow, int unsigned counter,
                                      output bit [31:0] value, output longint unsigned access);
    #1;
    access = env.cycle + 2;
    env.regs.read_flow_counter(flow, counter, value);
    if (env.cycle != access + 3)
      hfh_log::error($sformatf("flow %0d counter %0d read from cycle %0d returned in cycle %0d",
                               flow, counter, access, env.cycle));
  endtask

  // END OF TEST
  virtual task final_checks();
    bit [31:0] value;
    int unsigned total;

    // Per-flow counters
    total = 0;
    env.ul_scoreboard.drain();
    env.ul_scoreboard.count_late_sure();
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      int unsigned sent;
      int unsigned lo;
      int unsigned hi;
      longint unsigned access;
      sent = env.ul_scoreboard.total_sent[flow];
      total += sent;
      read_flow_counter_at(flow, HFH_CNT_UL_SENT, value, access);
      env.ul_scoreboard.sent_range(flow, access, lo, hi);
      if (value < lo || value > hi)
        hfh_log::error($sformatf("flow %0d SENT counter %0d in a read from cycle %0d, expected %0d to %0d of %0d messages seen%s",
                                 flow, value, access, lo, hi, sent,
                                 env.ul_scoreboard.cleared ? " (counters cleared)" : ""));
      env.regs.read_flow_counter(flow, HFH_CNT_UL_DROPPED, value);
      if (env.ul_scoreboard.cleared) begin
        if (value > env.ul_scoreboard.dropped_max[flow])
          hfh_log::error($sformatf("flow %0d DROPPED counter %0d, model allows up to %0d", flow,
                                   value, env.ul_scoreboard.dropped_max[flow]));
      end else if (value < env.ul_scoreboard.dropped_min[flow] ||
          value > env.ul_scoreboard.dropped_max[flow])
        hfh_log::error($sformatf("flow %0d DROPPED counter %0d, model allows %0d to %0d", flow,
                                 value, env.ul_scoreboard.dropped_min[flow],
                                 env.ul_scoreboard.dropped_max[flow]));
      read_flow_counter_at(flow, HFH_CNT_UL_DEADLINE, value, access);
      env.ul_scoreboard.late_range(flow, access, lo, hi);
      if (expect_no_deadline && value != 0)
        hfh_log::error($sformatf("flow %0d DEADLINE counter %0d with no deadline at risk", flow,
                                 value));
      else if (value > hi)
        hfh_log::error($sformatf("flow %0d DEADLINE counter %0d, only %0d left near or past their deadline",
                                 flow, value, hi));
      else if (value < lo)
        hfh_log::error($sformatf("flow %0d DEADLINE counter %0d, %0d left long after their deadline",
                                 flow, value, lo));
    end

    // Port counters
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      env.regs.read_global_counter(HFH_GCNT_PORT0_SYNC_LOSS + port, value);
      if (value != expected_sync_loss[port])
        hfh_log::error($sformatf("port %0d SYNC_LOSS counter %0d, expected %0d", port, value,
                                 expected_sync_loss[port]));
      env.regs.read_global_counter(HFH_GCNT_PORT0_SEQUENCE + port, value);
      if (expected_sequence[port] >= 0 && value != expected_sequence[port])
        hfh_log::error($sformatf("port %0d SEQUENCE counter %0d, expected %0d", port, value,
                                 expected_sequence[port]));
      env.regs.read_global_counter(HFH_GCNT_PORT0_UL_OVERRUN + port, value);
      if (!expect_overrun && value != 0)
        hfh_log::error($sformatf("port %0d UL_OVERRUN counter %0d", port, value));
    end

    // Picked messages wait in the uplink staging while the MAC stalls and may
    // leave long after their ring slots are reused. Their data is checked
    // above, so the count is only reported.
    if (env.ul_scoreboard.held_past_ring != 0)
      hfh_log::info($sformatf("%0d messages sent later than their ring holds BFs, such as %s",
                              env.ul_scoreboard.held_past_ring, env.ul_scoreboard.held_example));

    // Summary
    hfh_log::info($sformatf("uplink: %0d frames, %0d messages, %0d sent per counters, %0d groups",
                            env.ul_scoreboard.frames, env.ul_scoreboard.messages, total,
                            env.ul_model.groups));
    if (total == 0) hfh_log::error("no uplink message was sent");
    report_latency();
    if (check_pcap) run_pcap_check();
  endtask

  function void report_latency();
    real latency;
    latency = env.ul_scoreboard.latency_ns();
    hfh_log::metric("ul_latency_max_ns", $sformatf("%0.1f", latency));
    hfh_log::info($sformatf("largest latency %0.1f ns at %s", latency,
                            env.ul_scoreboard.latency_worst));
    if (latency_limit_ns > 0 && latency > latency_limit_ns)
      hfh_log::error($sformatf("uplink latency %0.1f ns over the %0.1f ns target", latency,
                               latency_limit_ns));
  endfunction

  // tshark decodes the capture and must agree with the model's common headers
  function void run_pcap_check();
    int status;
    env.ul_pcap.close();
    env.ul_scoreboard.close();
    status = $system({"dir=$PWD; while [ \"$dir\" != / ] && [ \"$dir\" != . ] && [ ! -f \"$dir/scripts/pcap_check.py\" ];",
                      " do dir=$(dirname \"$dir\"); done;",
                      " python3 \"$dir/scripts/pcap_check.py\" ul.pcap ul_model.jsonl"});
    if (status != 0) hfh_log::error($sformatf("pcap_check.py failed with status %0d", status));
  endfunction
endclass
