// Four ports at mixed options, several flows each, packed and flexible
class ul_mixed_ports_test extends ul_base_test;
  int unsigned ports_used = NUM_PORTS;
  int unsigned flows_per_port = 4;
  int unsigned max_n_log2 = 4;
  int unsigned bfs = 120;
  int unsigned ring_least = 36;  // room for a 16-BF message and the BFs behind it

  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  // Options whose rings fit the uplink region of 135 pages together
  function automatic void pick_options(ref int unsigned options[NUM_PORTS]);
    int unsigned pages;
    do begin
      pages = 0;
      foreach (options[p]) begin
        options[p] = env.rng.range(1, 11);
        pages += hfh_reg_helper::ring_pages(options[p],
                                            hfh_reg_helper::ring_bfs(options[p], ring_least));
      end
    end while (pages > 135);
  endfunction

  virtual task body();
    int unsigned options[NUM_PORTS];
    int unsigned next_flow;
    bit [NUM_PORTS-1:0] flexible;

    pick_options(options);
    setup_eth(env.rng.chance(50), env.cfg.eth.max_data_field);
    for (int unsigned port = 0; port < ports_used; port++)
      setup_port(port, options[port], ring_least);

    // The first flow moves down where the ports' full shares would run past
    // flow 63. The draw itself stays, so other seeds run as before.
    next_flow = env.rng.range(0, 3);
    if (next_flow + ports_used * flows_per_port > NUM_FLOWS)
      next_flow = NUM_FLOWS - ports_used * flows_per_port;
    for (int unsigned port = 0; port < ports_used; port++)
      setup_random_flows(port, next_flow, flows_per_port, max_n_log2, next_flow);
    flexible = NUM_PORTS'(env.rng.next());
    setup_table(flexible);
    hfh_log::info($sformatf("options %p, %0d flows, flexible ports %b", options, next_flow,
                            flexible));

    start_timing();
    for (int unsigned port = 0; port < ports_used; port++)
      start_port(port, Z_W'(env.rng.range(0, Z_COUNT - 1)), X_W'(env.rng.range(0, 255)));
    run_bfs(bfs);
    stop_and_drain();
  endtask
endclass

// Every flow in use, sixteen per port
class ul_flows64_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned options[NUM_PORTS] = '{5, 6, 7, 8};
    int unsigned next_flow;
    setup_eth(1'b0, 9000);
    foreach (options[p]) setup_port(p, options[p]);
    next_flow = 0;
    foreach (options[p]) setup_random_flows(p, next_flow, 16, 3, next_flow);
    if (next_flow != NUM_FLOWS) hfh_log::error($sformatf("only %0d flows fit", next_flow));
    setup_table(NUM_PORTS'(env.rng.next()));
    start_timing();
    foreach (options[p]) start_port(p, Z_W'(env.rng.range(0, 149)), X_W'(env.rng.range(0, 255)));
    run_bfs(80);
    stop_and_drain();
  endtask
endclass

// Many small messages due together, so frames fill to a limit
class ul_concat_test extends ul_base_test;
  bit by_length;  // the length limit binds, else the 64-message limit

  function new(hfh_env env, string name, bit by_length);
    super.new(env, name);
    this.by_length = by_length;
  endfunction

  virtual task body();
    int unsigned largest;
    int unsigned max_data_field;
    if (by_length) begin
      largest = ECPRI_HDR_BYTES + MSG_HDR_BYTES + data_bytes(16, 6, 1);
      max_data_field = largest + env.rng.range(0, 300);
      setup_eth(1'b0, max_data_field);
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        setup_port(port, 5);
        setup_flows(port, 4 * port, 4, 16, 6, 1);
      end
    end else begin
      max_data_field = 1500;
      setup_eth(1'b0, max_data_field);
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        setup_port(port, 3);
        setup_flows(port, 16 * port, 16, 8, 1, 0);
      end
    end
    setup_table('0);
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd10, 8'd0, 5, BEATS_BACK_TO_BACK);
    run_bfs(60);
    stop_and_drain();

    if (by_length) begin
      if (env.ul_scoreboard.longest_data_field + largest + 3 <= max_data_field)
        hfh_log::error($sformatf("no frame came near the %0d-byte limit, longest %0d",
                                 max_data_field, env.ul_scoreboard.longest_data_field));
    end else if (env.ul_scoreboard.frames_at_message_limit == 0) begin
      hfh_log::error($sformatf("no frame of 64 messages, most %0d",
                               env.ul_scoreboard.most_messages));
    end
  endtask
endclass

// One tiny message per BF, every frame padded to 46 octets
class ul_min_frames_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned flows[$];
    setup_eth(env.rng.chance(50));
    setup_port(0, 1);
    setup_flow(9, 0, 8, 1, 0);
    flows.push_back(9);
    setup_packed_table(flows);
    start_timing();
    start_port(0, 8'd3, 8'd17);
    run_bfs(60);
    stop_and_drain();
    if (env.ul_scoreboard.padded_frames != env.ul_scoreboard.frames)
      hfh_log::error($sformatf("%0d of %0d frames padded", env.ul_scoreboard.padded_frames,
                               env.ul_scoreboard.frames));
  endtask
endclass

// Z wraps from 149 to 0 while the radio frame number wraps from 4095 to 0
class ul_wrap_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    start_rfn = 12'd4095;
  endfunction

  virtual task body();
    int unsigned next_flow;
    setup_eth();
    setup_port(0, 4);
    setup_port(1, 8);
    setup_random_flows(0, 0, 3, 2, next_flow);
    setup_random_flows(1, next_flow, 3, 2, next_flow);
    setup_table(4'b0010);
    start_timing();
    start_port(0, 8'd149, 8'd150);
    start_port(1, 8'd149, 8'd180);
    run_bfs(140);
    stop_and_drain();
  endtask
endclass

// Random and bursty backpressure from the MAC
class ul_backpressure_test extends ul_mixed_ports_test;
  hfh_ready_mode_e ready_mode;

  function new(hfh_env env, string name, hfh_ready_mode_e ready_mode);
    super.new(env, name);
    this.ready_mode = ready_mode;
    flows_per_port = 6;
  endfunction

  virtual task body();
    env.mac_tx.mode = ready_mode;
    env.mac_tx.stall_percent = 50;
    super.body();
  endtask
endclass

// Aligned BF starts at 96 units: four option-9 ports or two option-10 ports,
// 64 flows of 180-bit containers at N=8
class ul_aligned_test extends ul_base_test;
  int unsigned option;

  function new(hfh_env env, string name, int unsigned option, real latency_limit_ns = 0);
    super.new(env, name);
    this.option = option;
    this.latency_limit_ns = latency_limit_ns;
  endfunction

  virtual task body();
    int unsigned ports;
    int unsigned per_port;
    ports = option == 10 ? 2 : 4;
    per_port = NUM_FLOWS / ports;
    setup_eth();
    for (int unsigned port = 0; port < ports; port++) begin
      setup_port(port, option);
      setup_flows(port, per_port * port, per_port, 15, 6, 3);
    end
    setup_table('0);
    start_timing();
    for (int unsigned port = 0; port < ports; port++)
      start_port(port, 8'd20, 8'd0, 3, BEATS_BACK_TO_BACK);
    run_bfs(100);
    stop_and_drain();
  endtask
endclass

// 64 flows at N=1, k=1, w=8: one message per flow per BF at a short budget
class ul_pick_rate_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      setup_port(port, 3);
      setup_flows(port, 16 * port, 16, 8, 1, 0, 2);
    end
    setup_table(NUM_PORTS'(env.rng.next()));
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd40, 8'd100, 2 * port, BEATS_BACK_TO_BACK);
    run_bfs(60);
    stop_and_drain();
  endtask
endclass

// A jump in X counts one discontinuity and drops the messages it breaks
class ul_discontinuity_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned next_flow;
    setup_eth();
    setup_port(0, 6);
    setup_random_flows(0, 20, 5, 3, next_flow);
    setup_table('1);
    start_timing();
    start_port(0, 8'd7, 8'd9);
    run_bfs(30);
    env.pcs_rx[0].jump(5);
    expected_sequence[0] = 1;
    run_bfs(40);
    stop_and_drain();
  endtask
endclass

// Random ports, flows, frame limit, backpressure and one line fault
class ul_random_test extends ul_mixed_ports_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned max_data_field;
    int unsigned port;
    ports_used = env.rng.range(1, NUM_PORTS);
    flows_per_port = env.rng.range(1, 16);
    max_n_log2 = env.rng.range(0, 4);
    max_data_field = env.rng.chance(30) ? env.rng.range(200, 9000) : 1500;
    env.cfg.eth.max_data_field = FRAME_LEN_W'(max_data_field);
    env.mac_tx.mode = hfh_ready_mode_e'(env.rng.range(0, 2));
    env.mac_tx.stall_percent = env.rng.range(10, 60);
    foreach (env.pcs_rx[p])
      env.pcs_rx[p].spacing = env.rng.chance(50) ? BEATS_RANDOM : BEATS_BACK_TO_BACK;
    fork
      super.body();
      begin
        env.wait_cycles(env.rng.range(40, 80) * BF_CYCLES);
        port = env.rng.range(0, ports_used - 1);
        expected_sequence[port] = -1;
        if (env.rng.chance(50)) begin
          env.pcs_rx[port].jump(env.rng.range(1, 300));
        end else begin
          env.pcs_rx[port].lose_sync(env.cycle + env.rng.range(1, 200),
                                     env.rng.range(1, 5 * BF_CYCLES));
          expected_sync_loss[port] = 1;
        end
      end
    join
  endtask
endclass

// Flows and table written after local time has locked, four option-9 ports
class ul_late_config_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) setup_port(port, 9);
    start_timing();
    while (!env.timing.locked) env.wait_cycles(1);
    env.wait_cycles(4 * BF_CYCLES);
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      setup_flows(port, 16 * port, 4, 15, 6, 3);
    setup_table('0);
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd20, 8'd0, 3, BEATS_BACK_TO_BACK);
    run_bfs(100);
    stop_and_drain();
  endtask
endclass

// A downlink table switch before the uplink one, four option-9 ports with 16
// flows each way, numbered alike. Only the uplink is checked.
class ul_after_dl_switch_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bit [31:0] status;
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      env.cfg.port[port].subchannel2 = env.rng.next();
      setup_port(port, 9);
    end

    // 16 downlink flows per port, 32 bytes per slot, packed
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned i = 0; i < 16; i++) begin
        int unsigned flow = 16 * port + i;
        env.regs.write(HFH_DL_SLOT(flow), 32'd32);
        env.regs.write(HFH_DL_MAP(flow), (32'(32 * flow) << HFH_DL_MAP_BASE_SHIFT) |
                                         (32'd32 << HFH_DL_MAP_SIZE_SHIFT));
        env.regs.write(HFH_DL_FLOW(flow), (32'd1 << HFH_FLOW_ENABLE_SHIFT) |
                                          (32'(port) << HFH_FLOW_PORT_SHIFT) |
                                          (32'd16 << HFH_FLOW_WIDTH_SHIFT) |
                                          (32'd2 << HFH_FLOW_SAMPLES_SHIFT));
        env.regs.write(HFH_DL_TABLE_ENTRY(1, flow), 32'(flow) << HFH_ENTRY_FLOW_SHIFT);
      end
      env.regs.write(HFH_DL_TABLE_RANGE(1, port), (32'(16 * port) << HFH_RANGE_FIRST_SHIFT) |
                                                   (32'd16 << HFH_RANGE_COUNT_SHIFT));
    end
    env.regs.write(HFH_CTRL, HFH_CTRL_DL_SWITCH_MASK);
    env.regs.poll(HFH_TABLE_STATUS, HFH_TABLE_STATUS_DL_BUSY_MASK, 0, "downlink table check");
    env.regs.read(HFH_TABLE_STATUS, status);
    if ((status & HFH_TABLE_STATUS_DL_DONE_MASK) == 0)
      hfh_log::error($sformatf("downlink table switch not done, TABLE_STATUS 0x%08x", status));

    for (int unsigned port = 0; port < NUM_PORTS; port++)
      setup_flows(port, 16 * port, 16, 15, 6, 3);
    setup_table('0);
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd20, 8'd0, 3, BEATS_BACK_TO_BACK);
    run_bfs(100);
    stop_and_drain();
  endtask
endclass

// Radio frame number decoded on every port. The links start at X = start_x
// of Z = 20 and run past X = 192 of Z = 21, so every message header after
// the first BFN words is checked against the frame number sent. Flows carry
// 180-bit containers at N = 8.
class ul_bfn_test extends ul_base_test;
  int unsigned options[NUM_PORTS];
  int unsigned start_x;
  int unsigned flows_per_port;

  function new(hfh_env env, string name, int unsigned options[NUM_PORTS], int unsigned start_x,
               int unsigned flows_per_port);
    super.new(env, name);
    this.options = options;
    this.start_x = start_x;
    this.flows_per_port = flows_per_port;
  endfunction

  virtual task body();
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      setup_port(port, options[port]);
      setup_flows(port, 16 * port, flows_per_port, 15, 6, 3);
    end
    setup_table('0);
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd20, X_W'(start_x), 3, BEATS_BACK_TO_BACK);
    run_bfs(460 - start_x);
    stop_and_drain();
  endtask
endclass
