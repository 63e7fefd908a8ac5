// Tunnel design-review load with every IQ flow compressed
class cw_comp_design_review_test extends cw_design_review_test;
  int unsigned width;
  int unsigned samples;
  int unsigned mantissa;

  function new(hfh_env env, string name, int unsigned width, int unsigned samples,
               int unsigned mantissa);
    super.new(env, name);
    this.width = width;
    this.samples = samples;
    this.mantissa = mantissa;
  endfunction

  // The register helper writes no mantissa, so the format word is built here
  task automatic setup_compressed_flow(int unsigned flow, int unsigned port);
    env.regs.set_ul_flow(flow, port, width, samples, 3);
    env.cfg.ul_flow[flow].compressed = 1'b1;
    env.cfg.ul_flow[flow].mantissa = WIDTH_W'(mantissa);
    env.regs.write(HFH_UL_BUDGET(flow), 32'(env.cfg.ul_flow[flow].budget));
    env.regs.write(HFH_UL_FLOW(flow), (32'(1) << HFH_FLOW_ENABLE_SHIFT) |
                                      (32'(1) << HFH_FLOW_COMPRESSED_SHIFT) |
                                      (32'(port) << HFH_FLOW_PORT_SHIFT) |
                                      (32'(width) << HFH_FLOW_WIDTH_SHIFT) |
                                      (32'(3) << HFH_FLOW_N_LOG2_SHIFT) |
                                      (32'(samples) << HFH_FLOW_SAMPLES_SHIFT) |
                                      (32'(mantissa) << HFH_FLOW_MANTISSA_SHIFT));
    env.cfg.ul_flow_enabled_at[flow] = hfh_log::cycle;
    env.ul_model.flow_enabled(flow);
    env.regs.ul_flow_on[flow] = 1'b1;
  endtask

  virtual task body();
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      setup_cw_port(port, 9, '1, 4'hF);
      for (int unsigned flow = 16 * port; flow < 16 * port + 16; flow++)
        setup_compressed_flow(flow, port);
    end
    setup_table('0);
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd20, 8'd40, 3, BEATS_BACK_TO_BACK);
    run_bfs(1100);
    stop_and_drain();
  endtask
endclass

// Frames that carry a control-word message behind an IQ message
class cw_concat_counter extends hfh_frame_listener;
  hfh_cfg      cfg;
  int unsigned frames;

  function new(hfh_cfg cfg);
    this.cfg = cfg;
  endfunction

  virtual function void frame_done(hfh_eth_frame frame);
    int unsigned header = cfg.eth.vlan_enable ? 18 : 14;
    int unsigned at = header;
    bit iq_seen = 1'b0;
    while (at + 4 <= frame.data.size()) begin
      int unsigned size = {frame.data[at+2], frame.data[at+3]};
      if (frame.data[at+1] == cfg.eth.type_cw && iq_seen) begin
        frames++;
        return;
      end
      if (frame.data[at+1] == cfg.eth.type_iq) iq_seen = 1'b1;
      if (!frame.data[at][0]) return;
      at += 4 + size;
      while ((at - header) % 4 != 0) at++;
    end
  endfunction
endclass

// A control-word message that becomes due beside a short IQ message is picked
// right behind it and joins that message's frame. Port 0 sends one 900-byte IQ
// message every 8 BFs, and ports 1 to 3 end a short IQ message and a
// control-word quarter together a little later, while that frame still drains.
// Their BF phases after port 0 can be set with +CONCAT_PHASE1= and the like.
class cw_ul_concat_test extends cw_base_test;
  cw_concat_counter concat;

  function new(hfh_env env, string name);
    super.new(env, name);
    concat = new(env.cfg);
    env.mac_tx.add_listener(concat);
  endfunction

  virtual task body();
    int unsigned phases[NUM_PORTS] = '{0, 20, 35, 50};
    for (int unsigned port = 1; port < NUM_PORTS; port++)
      void'($value$plusargs($sformatf("CONCAT_PHASE%0d=%%d", port), phases[port]));
    setup_eth();
    setup_port(0, 7);
    setup_flow(0, 0, 15, 30, 3);
    for (int unsigned port = 1; port < NUM_PORTS; port++) begin
      setup_cw_port(port, 3, random_ns(20) | 64'h4, 4'hF);
      setup_flow(16 * port, port, 8, 2, 0);
    end
    setup_table('0);
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd30, 8'd40, int'(phases[port]), BEATS_BACK_TO_BACK);
    run_bfs(660);
    for (int unsigned port = 1; port < NUM_PORTS; port++) min_cw_sent[port] = 8;
    stop_and_drain();
    hfh_log::metric("cw_after_iq_frames", $sformatf("%0d", concat.frames));
    if (concat.frames == 0)
      hfh_log::error("no frame carried a control-word message behind an IQ message");
  endtask
endclass
