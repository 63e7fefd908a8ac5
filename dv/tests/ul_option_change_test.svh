// OPTION CHANGE, UPLINK
// Every port in turn is disabled, given another option and a ring for it,
// and enabled again, while the other ports keep sending. The PCS model of
// the port restarts at the new option. Every message of the port after the
// change must carry the containers of BFs received at the new option, bit
// for bit, or not be sent because its group was not received whole. With
// flows_on the port's flows stay enabled throughout, so their sequence
// numbers must run on without a restart. Otherwise software disables them
// first and enables them again after the port, and they restart at 0.
class ul_option_change_test extends ul_base_test;
  int unsigned first_option[NUM_PORTS] = '{3, 5, 2, 7};
  int unsigned second_option[NUM_PORTS] = '{5, 2, 4, 3};
  int unsigned region[NUM_PORTS];
  bit          flows_on;

  function new(hfh_env env, string name, bit flows_on);
    super.new(env, name);
    this.flows_on = flows_on;
  endfunction

  function int unsigned pages_for(int unsigned option);
    return hfh_reg_helper::ring_pages(option, hfh_reg_helper::ring_bfs(option, 24));
  endfunction

  virtual task body();
    int unsigned base;
    setup_eth();

    // Each port's ring region fits both of its options
    base = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      int unsigned pages;
      pages = pages_for(first_option[port]);
      if (pages_for(second_option[port]) > pages) pages = pages_for(second_option[port]);
      region[port] = base;
      next_ring_page = base;
      setup_port(port, first_option[port], 24);
      base += pages;
    end

    // Flows that fit the smaller option of their port
    setup_flow(0, 0, 12, 4, 0);
    setup_flow(1, 0, 16, 3, 2);
    setup_flow(2, 1, 10, 3, 1);
    setup_flow(3, 1, 8, 4, 0);
    setup_flow(4, 2, 14, 2, 3);
    setup_flow(5, 2, 9, 5, 0);
    setup_flow(6, 3, 20, 5, 0);
    setup_flow(7, 3, 11, 6, 2);
    setup_table(4'b0100);
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'(40 + port), 8'(60 * port + 5));
    run_bfs(40);

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      change_option(port, second_option[port]);
      run_bfs(40);
    end
    stop_and_drain();
  endtask

  // Disable, new option and ring, enable, then the PCS at the new option
  task automatic change_option(int unsigned port, int unsigned option);
    int unsigned flows[$];
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++)
      if (env.cfg.ul_flow[flow].enable && env.cfg.ul_flow[flow].port == port) flows.push_back(flow);
    env.pcs_rx[port].stop();
    run_bfs(2);
    if (!flows_on) foreach (flows[i]) env.regs.disable_ul_flow(flows[i]);
    env.cfg.port[port].enable = 1'b0;
    env.regs.write_port(port);
    run_bfs(3);
    env.regs.set_port(port, option, region[port], hfh_reg_helper::ring_bfs(option, 24));
    env.regs.write_port(port);
    if (!flows_on)
      foreach (flows[i]) begin
        env.cfg.ul_flow[flows[i]].enable = 1'b1;
        env.regs.write_ul_flow(flows[i]);
      end
    hfh_log::info($sformatf("port %0d re-enabled at option %0d, ring of %0d BFs", port, option,
                            env.cfg.port[port].ul_ring_bfs));

    // Whether the first BF after the enable continues the BF before the
    // disable is not specified, so the port's discontinuities go unchecked
    expected_sequence[port] = -1;
    start_port(port, 8'(env.rng.range(0, 149)), 8'(env.rng.range(0, 255)));
  endtask
endclass
