class dl_base_test extends hfh_base_test;
  dl_env dl;
  dl_traffic traffic;
  int unsigned next_ring_page;
  int unsigned next_map;
  bit [RFN_W-1:0] start_rfn = 12'd200;
  longint lock_cycle;
  bit check_capture = 1'b1;
  int bfs = 200;  // traffic span of the standard run
  int ring_least = 24;  // uplink ring BFs at least

  function new(hfh_env env, string name);
    super.new(env, name);
    dl = new(env.vif, env.regs, env.cfg, env.seed);
    begin
      hfh_component list[$];
      dl.components(list);
      foreach (list[i]) env.add(list[i]);
    end
    traffic = new(dl.model, dl.driver, env.seed);

    // Counter comparisons come after the playout mismatches and must show
    hfh_log::print_limit = 200;
  endfunction

  // CONFIGURATION
  function void set_eth(bit vlan = 1'b0, int unsigned max_data_field = 1500);
    env.cfg.eth.dest_mac = 48'h02_1A_2B_3C_4D_01;
    env.cfg.eth.src_mac = 48'h02_1A_2B_3C_4D_02;
    env.cfg.eth.local_mac = 48'h02_1A_2B_3C_4D_03;
    env.cfg.eth.vlan_enable = vlan;
    env.cfg.eth.vlan_tci = 16'h6123;
    env.cfg.eth.rx_vlan_check = vlan;
    env.cfg.eth.max_data_field = FRAME_LEN_W'(max_data_field);
  endfunction

  function void set_port(int port, int option, longint tx_offset = 0, bit packed_port = 1'b1);
    int unsigned ring = hfh_reg_helper::ring_bfs(option, ring_least);
    env.regs.set_port(port, option, next_ring_page, ring);
    next_ring_page += hfh_reg_helper::ring_pages(option, ring);
    env.cfg.port[port].tx_offset = TX_OFFSET_W'(tx_offset);
    env.cfg.port[port].subchannel2 = env.rng.next();
    env.cfg.dl_table[0].packed_port[port] = packed_port;
  endfunction

  // M defaults to the data bytes, at least 4N
  function void set_flow(int flow, int port, int width, int samples, int n_log2,
                         int slot_bytes = 0, int seq_window = 0);
    hfh_dl_flow_cfg_t value = '0;
    int n = 1 << n_log2;
    int data_bytes = (2 * width * samples * n + 7) / 8;
    int ring_bytes;
    if (slot_bytes == 0) slot_bytes = (data_bytes > 4 * n) ? data_bytes : 4 * n;
    ring_bytes = (256 / n) * slot_bytes;
    value.enable = 1'b1;
    value.port = PORT_W'(port);
    value.width = WIDTH_W'(width);
    value.samples = SAMPLES_W'(samples);
    value.n_log2 = NLOG_W'(n_log2);
    value.slot_bytes = MSG_BYTE_W'(slot_bytes);
    value.map_base = MAP_W'(next_map);
    value.map_size = MAP_W'((ring_bytes + 255) / 256);
    value.seq_window = SEQ_W'(seq_window);
    next_map += (ring_bytes + 255) / 256;
    if (next_map > MAP_ENTRIES) hfh_log::error("test uses more page map entries than exist");
    env.cfg.dl_flow[flow] = value;
  endfunction

  function int container_bits(int flow);
    return 2 * int'(env.cfg.dl_flow[flow].width) * int'(env.cfg.dl_flow[flow].samples);
  endfunction

  // Flexible placement with random even gaps
  function void add_entry(int port, int flow);
    env.cfg.dl_table[0].add(port, flow, 0);
  endfunction

  function void place_flexible(int port, int flows[$]);
    int capacity = 120 * int'(option_mult(env.cfg.port[port].option));
    int used = 0;
    int spare;
    int position = 0;
    foreach (flows[i]) used += container_bits(flows[i]);
    spare = capacity - used;
    env.cfg.dl_table[0].packed_port[port] = 1'b0;
    foreach (flows[i]) begin
      int gap = 2 * int'(env.rng.range(0, spare / (2 * flows.size())));
      position += gap;
      spare -= gap;
      env.cfg.dl_table[0].add(port, flows[i], position);
      position += container_bits(flows[i]);
    end
  endfunction

  // The counter clear at the start, for other directions' checks
  virtual function void counters_cleared(longint cycle);
  endfunction

  // Every register before local time locks
  virtual task configure();
    dl.configure();
  endtask

  // START
  // Configure, lock local time, clear the counters and start checking
  task automatic start();
    configure();
    env.timing.start(env.cycle + 4, start_rfn);
    while (!dl.time_base.locked) env.wait_cycles(1);
    lock_cycle = dl.time_base.lock_cycle;
    env.wait_cycles(4 * BF_CYCLES);
    clear_counters();
    dl.start_checks(env.cycle);
    if (check_capture && dl.capture == null) dl.open_capture("dl.pcap", "dl_model.jsonl");
  endtask

  // The other directions take the clear at the first access cycle of the
  // clearing write, which comes two or more cycles after the call. The access
  // phase begins on a falling edge, where the cycle count may not have moved
  // on yet, so it is read 1 ps later.
  task automatic clear_counters();
    bit done;
    fork
      begin
        dl.clear_counters();
        done = 1'b1;
      end
    join_none
    do begin
      @(env.apb.access_phase);
      #1;
    end while (env.vif.apb_hfh_pwrite !== 1'b1 || env.vif.apb_hfh_paddr != APB_ADDR_W'(HFH_CTRL));
    counters_cleared(longint'(env.cycle));
    wait (done);
  endtask

  task automatic run_bfs(int count);
    env.wait_cycles(longint'(count) * BF_CYCLES);
  endtask

  // Traffic for the next count BFs of playout, from a few BFs ahead
  task automatic standard_traffic(int count);
    longint from_cycle = env.cycle + traffic.lead_max + 4 * BF_CYCLES;
    traffic.make(from_cycle, from_cycle + longint'(count) * BF_CYCLES);
  endtask

  // Wait for the frames and the BFs they fill
  task automatic finish_traffic();
    dl.wait_idle(longint'(bfs + 400) * BF_CYCLES);
    dl.drain();
  endtask

  // DIRECTED MESSAGES
  function longint port_bf(int port);
    return dl.time_base.port_bf_at(port, env.cycle);
  endfunction

  // One message alone in a frame whose tlast lands in the given cycle on an
  // idle link
  function dl_message single(int flow, longint abs_bf, longint tlast_cycle, int seq = -1);
    dl_message message;
    dl_frame frame = dl.model.new_frame();
    if (seq < 0) begin
      seq = traffic.next_seq[flow];
      traffic.next_seq[flow] = (seq + 1) & 'hffff;
    end
    message = dl.model.new_message(flow, abs_bf, seq);
    frame.add(message);
    frame.build();
    frame.due_cycle = tlast_cycle - frame.beats() + 1;
    dl.driver.push(frame);
    return message;
  endfunction

  function dl_frame frame_of(dl_message messages[$], longint due_cycle);
    dl_frame frame = dl.model.new_frame();
    foreach (messages[i]) frame.add(messages[i]);
    frame.due_cycle = due_cycle;
    return frame;
  endfunction

  // Every page is free again once the play position has left the last
  // page slot of every flow
  bit check_pages = 1'b1;

  task automatic check_pages_free();
    bit [31:0] value;
    int wait_bfs = 0;
    foreach (dl.model.flows[f]) begin
      if (dl.model.flows[f].enable) begin
        int span = (256 * dl.model.flows[f].n() + dl.model.flows[f].slot_bytes - 1) /
            dl.model.flows[f].slot_bytes;
        if (span > wait_bfs) wait_bfs = span;
      end
    end
    run_bfs(wait_bfs + 8);
    dl.read(HFH_FREE_PAGES, value);
    value &= HFH_FREE_PAGES_COUNT_MASK;
    if (int'(value) != dl.pool_pages) begin
      dl.model.error($sformatf("%0d pages free after the run, %0d at the start", value,
                               dl.pool_pages));
    end
  endtask

  // END OF TEST
  virtual task final_checks();
    if (check_pages) check_pages_free();
    dl.finish();
    if (check_capture) dl.check_capture("dl.pcap", "dl_model.jsonl");
    if (dl.model.messages.size() == 0) hfh_log::error("dl: no message was sent");
    if (dl.checked_bfs() == 0) hfh_log::error("dl: no transmitted BF was checked");
  endtask
endclass
