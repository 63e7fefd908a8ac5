// FULL TABLE ON ONE PORT
typedef enum {
  DL_ENTRIES_ONE_PORT,  // flows 0 to 63 on port 0 at option 10
  DL_ENTRIES_DRAWN,  // 40 to 64 flows on one port, option drawn to fit
  DL_ENTRIES_TWO_PORTS  // 64 flows split unevenly over two ports
} dl_port_entries_e;

class dl_port_entries_load extends dl_swept_load;
  int container_bits = 16;

  function new(dl_base_test test);
    super.new(test, DL_SWEPT_FULL);
    switched_port = -1;
    lead_min = 20;
    lead_max = 40;
    frame_least = 1;
    frame_most = 8;
    shared_lead = 1'b0;
  endfunction

  // CONFIGURATION
  function void configure_entries(dl_port_entries_e kind);
    int flows[$];
    int options[$];
    test.set_eth();
    case (kind)
      DL_ENTRIES_ONE_PORT: begin
        for (int f = 0; f < NUM_FLOWS; f++) flows.push_back(f);
        fill_port(0, 10, flows);
      end
      DL_ENTRIES_DRAWN: begin
        int count = int'(draw.range(40, NUM_FLOWS));
        int port = int'(draw.range(0, NUM_PORTS - 1));
        shuffled_flows(flows);
        while (flows.size() > count) void'(flows.pop_back());
        fitting_options(count, 96, options);
        fill_port(port, pick(options), flows);
      end
      DL_ENTRIES_TWO_PORTS: begin
        int major = int'(draw.range(59, 62));
        int major_port = int'(draw.range(0, NUM_PORTS - 1));
        int minor_port = (major_port + int'(draw.range(1, NUM_PORTS - 1))) % NUM_PORTS;
        int major_option;
        int major_flows[$];
        int minor_flows[$];
        shuffled_flows(flows);
        foreach (flows[i]) begin
          if (i < major) major_flows.push_back(flows[i]);
          else minor_flows.push_back(flows[i]);
        end
        fitting_options(major, 95, options);
        major_option = pick(options);
        fill_port(major_port, major_option, major_flows);
        fitting_options(minor_flows.size(), 96 - int'(option_mult(OPTION_W'(major_option))),
                        options);
        fill_port(minor_port, pick(options), minor_flows);
      end
      default: ;
    endcase

    foreach (env.cfg.port[p])
      if (env.cfg.port[p].enable)
        hfh_log::info($sformatf("port %0d option %0d, TX_OFFSET %0d, %0d entries (%0d of %0d IQ bits)",
                                p, env.cfg.port[p].option, env.cfg.port[p].tx_offset,
                                port_flows[p].size(), port_flows[p].size() * container_bits,
                                120 * int'(option_mult(env.cfg.port[p].option))));
  endfunction

  // Options 3 to 10 whose IQ block holds the containers, within the units left
  function void fitting_options(int count, int units, output int options[$]);
    options.delete();
    for (int option = 3; option <= 10; option++) begin
      int m = int'(option_mult(OPTION_W'(option)));
      if (120 * m >= count * container_bits && m <= units) options.push_back(option);
    end
    if (options.size() == 0) hfh_log::error($sformatf("no option holds %0d containers", count));
  endfunction

  function int pick(int options[$]);
    return options[draw.range(0, options.size() - 1)];
  endfunction

  function void shuffled_flows(output int flows[$]);
    flows.delete();
    for (int f = 0; f < NUM_FLOWS; f++) flows.push_back(f);
    for (int i = flows.size() - 1; i > 0; i--) begin
      int j = int'(draw.range(0, i));
      int keep = flows[i];
      flows[i] = flows[j];
      flows[j] = keep;
    end
  endfunction

  // Every entry is one 16-bit container (w = 8, k = 1, N = 8, 32-byte slots)
  function void fill_port(int port, int option, int flows[$]);
    test.set_port(port, option, longint'(draw.range(0, RF_CYCLES - 1)));
    foreach (flows[i]) add_flow(flows[i], port, 8, 1, 3, 32);
  endfunction

  // Distinct BFs of the port in which a message played
  function int data_bfs(int port);
    bit seen[longint];
    foreach (dl.model.messages[i]) begin
      dl_message message = dl.model.messages[i];
      if (message.port != port || !message.played) continue;
      for (int b = 0; b < message.n(); b++) seen[message.abs_bf + b] = 1'b1;
    end
    return seen.size();
  endfunction
endclass

class dl_port_entries_test extends dl_base_test;
  dl_port_entries_load load;
  dl_port_entries_e kind;
  int played_bfs = 1500;  // traffic span past the first message's BF
  int least_data_bfs = 60;

  function new(hfh_env env, string name, dl_port_entries_e kind);
    super.new(env, name);
    this.kind = kind;
    load = new(this);
    env.cycle_limit = 400_000;
  endfunction

  virtual task body();
    load.configure_entries(kind);
    dl.driver.line_rate = 1'b1;
    start();
    load.start_traffic();
    foreach (load.port_flows[p]) begin
      longint first;
      if (load.port_flows[p].size() == 0) continue;
      first = load.next_bf[load.port_flows[p][0]];
      hfh_log::info($sformatf("port %0d: first BF sent in cycle %0d, data from BF %0d/%0d/%0d in cycle %0d",
                              p, dl.monitors[p].first_start, dl_abs_rfn(first), dl_abs_z(first),
                              dl_abs_x(first), dl.time_base.port_start(p, first)));
    end
    run_bfs(load.lead_min + 1 + played_bfs);
    load.stop_traffic();
    load.drain();
    load.report(name);
  endtask

  virtual task final_checks();
    load.check_played(-1);
    foreach (load.port_flows[p]) begin
      int count;
      if (load.port_flows[p].size() == 0) continue;
      count = load.data_bfs(p);
      hfh_log::info($sformatf("port %0d: samples played in %0d BFs", p, count));
      if (count < least_data_bfs)
        dl.model.error($sformatf("port %0d played samples in %0d BFs, fewer than %0d", p, count,
                                 least_data_bfs));
    end
    super.final_checks();
  endtask
endclass
