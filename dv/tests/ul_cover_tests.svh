// Ports that start in the last hyperframe of a radio frame before its BFN
// words, so the framers decode the radio frame number, and then wrap Z and
// the radio frame number together while flows are picked. The whole-frame
// variant starts in radio frame 4094 and runs through all of frame 4095.
class ul_rfn_wrap_test extends ul_base_test;
  bit whole_frame;

  function new(hfh_env env, string name, bit whole_frame = 1'b0);
    super.new(env, name);
    this.whole_frame = whole_frame;
    start_rfn = whole_frame ? 12'd4094 : 12'd4095;
    if (whole_frame) env.cycle_limit = 4_000_000;
  endfunction

  virtual task body();
    setup_eth();
    setup_port(0, 3);
    setup_flows(0, 0, 3, 12, 4, 0);
    if (!whole_frame) begin
      setup_port(1, 7);
      setup_flows(1, 3, 4, 16, 6, 1);
    end
    setup_table(4'b0000);
    start_timing();
    start_port(0, 8'd149, 8'd60, 5, BEATS_BACK_TO_BACK);
    if (!whole_frame) start_port(1, 8'd149, 8'd100, 40);
    run_bfs(whole_frame ? 150 * 256 + 250 : 250);
    stop_and_drain();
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
