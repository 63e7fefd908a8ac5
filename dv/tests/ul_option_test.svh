// One port and one flow at a given line-rate option
class ul_option_test extends ul_base_test;
  int unsigned option;
  bit          timing = 1'b1;  // no radio frame pulse means no deadline runs

  function new(hfh_env env, string name, int unsigned option, bit timing = 1'b1);
    super.new(env, name);
    this.option = option;
    this.timing = timing;
  endfunction

  static function int unsigned message_bytes(int unsigned width, int unsigned samples,
                                            int unsigned n_log2);
    return ECPRI_HDR_BYTES + MSG_HDR_BYTES + (2 * width * samples * (1 << n_log2) + 7) / 8;
  endfunction

  virtual task body();
    int unsigned flow;
    int unsigned width;
    int unsigned samples;
    int unsigned n_log2;
    int unsigned capacity;
    int unsigned flows[$];
    int unsigned max_data_field;

    // Flow that fits the IQ block
    capacity = 120 * option_mult(OPTION_W'(option));
    flow = env.rng.range(0, NUM_FLOWS - 1);
    width = env.rng.range(8, 20);
    samples = env.rng.range(1, capacity / (2 * width));
    n_log2 = env.rng.range(0, 4);
    max_data_field = 1500;
    while (message_bytes(width, samples, n_log2) > max_data_field) begin
      if (max_data_field < 9000) max_data_field = 9000;
      else n_log2--;
    end
    hfh_log::info($sformatf("option %0d flow %0d w %0d k %0d N %0d max %0d", option, flow, width,
                            samples, 1 << n_log2, max_data_field));

    setup_eth(env.rng.chance(50), max_data_field);
    // A 16-BF message stays protected while it streams out at line rate, so
    // the ring holds the message and the BFs that arrive meanwhile.
    setup_port(0, option, 2 * (1 << n_log2) + 4 > 20 ? 2 * (1 << n_log2) + 4 : 20);
    setup_flow(flow, 0, width, samples, n_log2, timing ? 255 : 0);
    flows.push_back(flow);
    if (env.rng.chance(50)) begin
      setup_packed_table(flows);
    end else begin
      hfh_table table_copy;
      table_copy = env.regs.ul_inactive_table();
      table_copy.clear();
      place_flexible(table_copy, 0, flows);
      env.regs.ul_table_initial();
    end

    if (timing) start_timing();
    start_port(0, Z_W'(env.rng.range(0, Z_COUNT - 1)), X_W'(env.rng.range(0, 255)));
    run_bfs(12 * (1 << n_log2) + 20);
    stop_and_drain();
  endtask
endclass
