// One port and one flow at a given line-rate option
class ul_option_test extends ul_base_test;
  int unsigned option;

  function new(hfh_env env, string name, int unsigned option);
    super.new(env, name);
    this.option = option;
  endfunction

  virtual task body();
    int unsigned flow;
    int unsigned width;
    int unsigned samples;
    int unsigned n_log2;
    int unsigned capacity;
    int unsigned flows[$];

    // Flow that fits the IQ block
    capacity = 120 * option_mult(OPTION_W'(option));
    flow = env.rng.range(0, NUM_FLOWS - 1);
    width = env.rng.range(8, 20);
    samples = env.rng.range(1, capacity / (2 * width));
    n_log2 = env.rng.range(0, 4);
    hfh_log::info($sformatf("option %0d flow %0d w %0d k %0d N %0d", option, flow, width, samples,
                            1 << n_log2));

    setup_eth();
    setup_port(0, option);
    setup_flow(flow, 0, width, samples, n_log2);
    flows.push_back(flow);
    if (env.rng.chance(50)) begin
      setup_packed_table(flows);
    end else begin
      env.cfg.ul_table[0].clear();
      place_flexible(env.cfg.ul_table[0], 0, flows);
      env.regs.ul_table_initial(0);
    end

    start_timing();
    start_port(0, Z_W'(env.rng.range(0, Z_COUNT - 1)), X_W'(env.rng.range(0, 255)));
    run_bfs(12 * (1 << n_log2) + 20);
    stop_and_drain();
  endtask
endclass
