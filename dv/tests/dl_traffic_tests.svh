// One flow on one port
class dl_one_flow_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    set_eth();
    set_port(0, 3);
    set_flow(0, 0, 15, 2, 1);
    add_entry(0, 0);
    start();
    traffic.use_enabled_flows();
    standard_traffic(bfs);
    finish_traffic();
  endtask
endclass

// Four ports at mixed options, packed and flexible, with tvalid gaps
class dl_many_flows_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int options[NUM_PORTS] = '{2, 5, 11, 8};
    int flow = 0;
    set_eth(1'b1);
    foreach (options[p]) set_port(p, options[p], 87 * int'(env.rng.range(0, 40)) +
                                  int'(env.rng.range(0, 86)));
    foreach (options[p]) begin
      int capacity = 120 * int'(option_mult(4'(options[p])));
      int used = 0;
      int flows[$];
      repeat (4) begin
        int width = int'(env.rng.range(8, 20));
        int n_log2 = int'(env.rng.range(0, 4));
        int samples = int'(env.rng.range(1, 4));
        if (used + 2 * width * samples > capacity) break;
        set_flow(flow, p, width, samples, n_log2, 0, 64);
        used += 2 * width * samples;
        flows.push_back(flow);
        flow++;
      end
      if (p % 2 == 1) place_flexible(p, flows);
      else foreach (flows[i]) add_entry(p, flows[i]);
    end
    dl.driver.gap_percent = 10;
    start();
    traffic.use_enabled_flows();
    standard_traffic(bfs);
    finish_traffic();
  endtask
endclass

// Wide spread of delay, so messages arrive far out of order
class dl_reorder_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    set_eth();
    set_port(0, 5);
    set_port(1, 1);
    set_flow(0, 0, 16, 3, 0);
    set_flow(1, 0, 12, 4, 2);
    set_flow(2, 0, 9, 2, 4);
    set_flow(3, 1, 8, 3, 1);
    add_entry(0, 0);
    add_entry(0, 1);
    add_entry(0, 2);
    add_entry(1, 3);
    traffic.lead_min = 4 * BF_CYCLES;
    traffic.lead_max = 110 * BF_CYCLES;
    traffic.pack_messages = 3;
    start();
    traffic.use_enabled_flows();
    standard_traffic(bfs);
    finish_traffic();
  endtask
endclass

// Duplicates of accepted messages with fresh samples, which must never play
class dl_duplicate_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    set_eth();
    set_port(0, 4);
    set_flow(0, 0, 16, 2, 0);
    set_flow(1, 0, 10, 3, 3, 0, 32);
    add_entry(0, 0);
    add_entry(0, 1);
    traffic.duplicate_percent = 30;
    start();
    traffic.use_enabled_flows();
    standard_traffic(bfs);
    finish_traffic();
  endtask
endclass

// Bad frames by tuser, each sent again as a good frame
class dl_bad_frame_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    set_eth();
    set_port(0, 3);
    set_flow(0, 0, 16, 2, 0);
    set_flow(1, 0, 8, 4, 2, 0, 16);
    add_entry(0, 0);
    add_entry(0, 1);
    traffic.bad_percent = 20;
    dl.driver.gap_percent = 5;
    start();
    traffic.use_enabled_flows();
    standard_traffic(bfs);
    finish_traffic();
  endtask
endclass
