// Four option-9 ports with 16 compressed flows each at N = 8, every port
// starting its BFs in the same cycle
class comp_ul_latency_test extends comp_base_test;
  int unsigned width;
  int unsigned samples;
  int unsigned mantissa;

  function new(hfh_env env, string name, int unsigned width, int unsigned samples,
               int unsigned mantissa);
    super.new(env, name);
    this.width = width;
    this.samples = samples;
    this.mantissa = mantissa;
    check_dl = 1'b0;
    ul.latency_limit_ns = 3000.0;
  endfunction

  // Shaped samples in every container, with the same first cycle on each port
  task automatic start_aligned_ports(longint unsigned first);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      hfh_table table_copy = env.cfg.ul_table[env.regs.ul_copy];
      sources[port].containers.delete();
      foreach (table_copy.entries[port][i]) begin
        int unsigned flow = table_copy.entries[port][i].flow;
        void'(sources[port].add(env.cfg.ul_flow[flow].width, env.cfg.ul_flow[flow].samples,
                                env.cfg.ul_offset(env.regs.ul_copy, port, flow)));
      end
      sources[port].start(env.cfg.port[port].option, first, start_rfn, 8'd20, 8'd0);
    end
  endtask

  virtual task comp_body();
    ul.setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      setup_port(port, 9, 0, 1'b1, 20);
      for (int unsigned flow = 16 * port; flow < 16 * port + 16; flow++)
        setup_ul_flow(flow, port, width, samples, 3, mantissa);
    end
    ul.setup_table('0);
    start(1'b0);
    hfh_log::info($sformatf("load: 64 flows of w %0d k %0d N 8 at M %0d, %0d bytes each", width,
                            samples, mantissa, ul_message_bytes(width, samples, 3, mantissa)));
    start_aligned_ports(env.cycle + 23);
    ul.run_bfs(100);
    stop_sources();
    ul.stop_and_drain();
  endtask
endclass
