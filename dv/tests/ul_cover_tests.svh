// Ports that start in hyperframe 148 or 149 of radio frame 4095, before the
// BFN words at X = 128 and 192, and run into radio frame 0. Every message sent
// after the words is checked against the model, and each flow must send its
// last group of frame 4095 followed by its first group of frame 0. The
// whole-frame variant starts one option-1 port in the last hyperframe of
// radio frame 4094 and runs through all of frame 4095.
class ul_rfn_wrap_test extends ul_base_test;
  bit          whole_frame;
  int unsigned first_z[NUM_PORTS];
  int unsigned first_x[NUM_PORTS];
  bit          port_used[NUM_PORTS];

  function new(hfh_env env, string name, bit whole_frame = 1'b0);
    super.new(env, name);
    this.whole_frame = whole_frame;
    start_rfn = whole_frame ? 12'd4094 : 12'd4095;
    if (whole_frame) env.cycle_limit = 3_500_000;
  endfunction

  task automatic start_wrap_port(int unsigned port, int unsigned z, int unsigned x, int phase);
    port_used[port] = 1'b1;
    first_z[port] = z;
    first_x[port] = x;
    start_port(port, Z_W'(z), X_W'(x), phase, BEATS_BACK_TO_BACK);
  endtask

  virtual task body();
    setup_eth();
    if (whole_frame) begin
      setup_port(0, 1);
      setup_flow(0, 0, 15, 2, 4);
      setup_flow(1, 0, 10, 3, 3);
      setup_table(4'b0000);
      start_timing();
      start_wrap_port(0, 149, 60, 5);
      run_bfs(150 * 256 + 250);
    end else begin
      // Options 1, 3 and 7 with every N
      setup_port(0, 1);
      setup_flow(0, 0, 8, 3, 0);
      setup_flow(1, 0, 12, 3, 2);
      setup_port(1, 3);
      setup_flow(2, 1, 16, 4, 1);
      setup_flow(3, 1, 20, 3, 3);
      setup_flow(4, 1, 9, 5, 4);
      setup_port(2, 7);
      setup_flow(5, 2, 14, 20, 4);
      setup_flow(6, 2, 18, 10, 0);
      setup_table(4'b0100);
      start_timing();
      start_wrap_port(0, 148, 0, 5);
      start_wrap_port(1, 148, 90, 40);
      start_wrap_port(2, 149, 20, 70);
      run_bfs(600);
    end
    stop_and_drain();
  endtask

  virtual task final_checks();
    super.final_checks();
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      int unsigned port;
      int unsigned n;
      int unsigned before_words;
      if (!env.cfg.ul_flow[flow].enable) continue;
      port = env.cfg.ul_flow[flow].port;
      if (!port_used[port]) continue;

      // Groups that begin before the port decodes the BFN words at X = 192
      n = env.cfg.ul_n(flow);
      before_words = 191 / n + 1 - (first_x[port] + n - 1) / n;
      if (env.ul_scoreboard.rfn_unchecked[flow] > before_words)
        hfh_log::error($sformatf("flow %0d: %0d messages without a known radio frame number, at most %0d begin before X = 192 of Z = %0d",
                                 flow, env.ul_scoreboard.rfn_unchecked[flow], before_words,
                                 first_z[port]));
      if (env.ul_scoreboard.rfn_wraps[flow] != 1)
        hfh_log::error($sformatf("flow %0d: %0d checked wraps from radio frame 4095 to 0, expected 1",
                                 flow, env.ul_scoreboard.rfn_wraps[flow]));
      hfh_log::info($sformatf("flow %0d: %0d messages with the radio frame number checked, %0d before the BFN words",
                              flow, env.ul_scoreboard.rfn_checked[flow],
                              env.ul_scoreboard.rfn_unchecked[flow]));
    end
  endtask
endclass

// One port alone takes a jump in X, then a fall of sync inside a message
class ul_port_faults_test extends ul_base_test;
  int unsigned port;

  function new(hfh_env env, string name, int unsigned port);
    super.new(env, name);
    this.port = port;
  endfunction

  virtual task body();
    bit [31:0] value;

    setup_eth();
    setup_port(port, 4);
    setup_flows(port, 8 * port, 3, 14, 5, 2);
    setup_table(4'b0000);
    start_timing();
    start_port(port, 8'd70, 8'd33);
    run_bfs(30);

    // Discontinuity
    env.pcs_rx[port].jump(5);
    run_bfs(20);
    env.regs.read_global_counter(HFH_GCNT_PORT0_SEQUENCE + port, value);
    if (value != 1)
      hfh_log::error($sformatf("port %0d SEQUENCE counter %0d after one jump", port, value));

    // Sync loss
    env.pcs_rx[port].lose_sync(env.cycle + 3 * BF_CYCLES + 50, 3 * BF_CYCLES);
    expected_sync_loss[port] = 1;
    expected_sequence[port] = -1;
    run_bfs(40);
    stop_and_drain();
  endtask
endclass
