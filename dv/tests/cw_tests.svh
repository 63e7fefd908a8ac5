// Uplink tunnel on four ports of one option: every subchannel on port 0,
// random selections on ports 1 and 3, subchannel 2 alone on port 2. Two IQ
// flows per port run beside it.
class cw_ul_option_test extends cw_base_test;
  int unsigned option;

  function new(hfh_env env, string name, int unsigned option);
    super.new(env, name);
    this.option = option;
  endfunction

  virtual task body();
    bit [63:0] ns[NUM_PORTS];
    bit [3:0] xs[NUM_PORTS];
    int unsigned next_flow;
    ns[0] = '1;
    xs[0] = 4'hF;
    ns[1] = random_ns(50);
    xs[1] = random_xs();
    ns[2] = 64'h4;
    xs[2] = 4'b0101;
    ns[3] = random_ns(10);
    xs[3] = 4'b1000;
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      setup_cw_port(port, option, ns[port], xs[port]);
      setup_random_flows(port, 16 * port, 2, 2, next_flow);
    end
    setup_table('0);
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd30, X_W'(40 + 7 * port));

    // About 1.6 hyperframes, every selected quarter after the first one whole
    run_bfs(440);
    foreach (min_cw_sent[p]) min_cw_sent[p] = $countones(xs[p]);
    stop_and_drain();
  endtask
endclass

// Uplink faults: an X jump inside a quarter on port 0, a sync loss on port 1,
// and on port 2 a jump that lands on the first BF of a quarter, which is then
// not good and counts CW_DROPPED.
class cw_ul_faults_test extends cw_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  task automatic jump_to_quarter(int unsigned port);
    int unsigned x;
    int unsigned skip;
    while (env.cycle != env.pcs_rx[port].window_start + 10) env.wait_cycles(1);
    x = env.pcs_rx[port].x;
    skip = (CW_MSG_BFS - (x + 1) % CW_MSG_BFS) % CW_MSG_BFS;
    if (skip == 0) skip = CW_MSG_BFS;
    env.pcs_rx[port].jump(skip);
  endtask

  virtual task body();
    setup_eth();
    for (int unsigned port = 0; port < 3; port++) begin
      setup_cw_port(port, 3, random_ns(30), 4'hF);
      setup_flow(16 * port, port, 12, 4, 2);
    end
    setup_table('0);
    start_timing();
    for (int unsigned port = 0; port < 3; port++) start_port(port, 8'd3, 8'd20);
    run_bfs(200);
    env.pcs_rx[0].jump(17);
    expected_sequence[0] = 1;
    env.pcs_rx[1].sync_returns = 1'b1;
    env.pcs_rx[1].lose_sync(env.cycle + 30, 2 * BF_CYCLES);
    expected_sync_loss[1] = 1;
    expected_sequence[1] = -1;
    jump_to_quarter(2);
    expected_sequence[2] = 1;
    run_bfs(300);
    min_cw_sent[0] = 4;
    min_cw_sent[1] = 4;
    min_cw_sent[2] = 4;
    stop_and_drain();
  endtask
endclass

// Design-review load: four option-9 ports (96 units), 64 flows of 180-bit
// containers at N = 8, the MAC at 50 Gb/s, and the tunnel on every port with
// every free subchannel of every quarter. No IQ message may be dropped or
// late, the uplink latency must stay within 3 us, and every quarter is sent
// or counted dropped.
class cw_design_review_test extends cw_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    latency_limit_ns = 3000.0;
    cw_ul.staging_may_drop = 1'b1;
  endfunction

  virtual task body();
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      setup_cw_port(port, 9, '1, 4'hF);
      setup_flows(port, 16 * port, 16, 15, 6, 3);
    end
    setup_table('0);
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd20, 8'd40, 3, BEATS_BACK_TO_BACK);
    run_bfs(1100);
    stop_and_drain();
  endtask

  // Every quarter after the first one whole is sent or counted
  virtual task final_checks();
    int unsigned quarters;
    int unsigned sent;
    int unsigned dropped;
    super.final_checks();
    quarters = 0;
    sent = 0;
    dropped = 0;
    foreach (cw_ul.quarters[p]) begin
      bit [31:0] port_sent;
      bit [31:0] port_dropped;
      read_cw_counter(p, CW_CNT_SENT, port_sent);
      read_cw_counter(p, CW_CNT_DROPPED, port_dropped);
      if (port_sent + port_dropped != cw_ul.quarters[p])
        hfh_log::error($sformatf("port %0d: %0d control-word messages sent and %0d dropped for %0d quarters",
                                 p, port_sent, port_dropped, cw_ul.quarters[p]));
      quarters += cw_ul.quarters[p];
      sent += port_sent;
      dropped += port_dropped;
    end
    hfh_log::metric("cw_quarters", $sformatf("%0d", quarters));
    hfh_log::metric("cw_sent", $sformatf("%0d", sent));
    hfh_log::metric("cw_dropped", $sformatf("%0d", dropped));
  endtask
endclass

// Downlink insertion on four ports of different options. Every selected
// quarter three quarters ahead gets a message, the batch in random order over
// several frames. Port 1 tunnels subchannel 2, and port 3 loses a third of
// its quarters. The offsets variant gives every port its own BF numbering.
class cw_dl_insert_test extends cw_base_test;
  bit offsets;  // each port at its own transmit offset, up to 20 BFs

  function new(hfh_env env, string name, bit offsets = 1'b0);
    super.new(env, name);
    this.offsets = offsets;
    check_iq = 1'b0;
    check_dl_capture = 1'b1;
  endfunction

  virtual task body();
    int unsigned options[NUM_PORTS] = '{1, 2, 8, 11};
    cw_driver.open_capture("cw_dl.pcap", "cw_dl.jsonl");
    if (offsets)
      foreach (env.cfg.port[p]) env.cfg.port[p].tx_offset = TX_OFFSET_W'(env.rng.range(1, 20 * BF_CYCLES));
    setup_eth();
    setup_cw_port(0, options[0], random_ns(40), 4'hF);
    setup_cw_port(1, options[1], random_ns(20) | 64'h4, 4'b1011);
    setup_cw_port(2, options[2], '1, 4'hF);
    setup_cw_port(3, options[3], random_ns(60), random_xs());
    start_timing();

    // A port that has not sent its first BF counts every message early
    if (offsets) begin
      while (!env.timing.locked) env.wait_cycles(1);
      env.wait_cycles(22 * BF_CYCLES);
    end
    supply_quarters(12, 4'b1000, 33);
    finish_downlink();
  endtask
endclass

// Downlink checks on port 0 (option 2, every quarter selected), one quarter
// per case: a duplicate in a later frame, a duplicate in the same frame, one
// BF too late, just in time, every format fault, the early limit and one
// quarter beyond it, an unknown flow, a wrong revision and lost quarters.
// Every timed case sits outside the bands where either outcome is allowed, so
// each message has exactly one outcome here.
class cw_dl_checks_test extends cw_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    check_iq = 1'b0;
    check_dl_capture = 1'b1;
  endfunction

  function void send_at(hfh_cw_dl_message messages[$], longint due);
    hfh_cw_dl_frame frame;
    frame = cw_dl.new_frame(due);
    foreach (messages[i]) frame.messages.push_back(messages[i]);
    cw_driver.push(frame);
  endfunction

  // Wait until port 0 is in BF phase of quarter q
  task automatic wait_until_quarter(longint q, int unsigned phase);
    while (cw_dl.port_bf_at(0, now()) < q * CW_MSG_BFS + phase ||
           now() - cw_dl.port_start(0, cw_dl.port_bf_at(0, now())) < 2)
      env.wait_cycles(1);
  endtask

  virtual task body();
    longint q0;
    longint base;
    hfh_cw_dl_message message;
    hfh_cw_dl_message list[$];
    cw_driver.open_capture("cw_dl.pcap", "cw_dl.jsonl");
    setup_eth();
    setup_cw_port(0, 2, random_ns(50), 4'hF);
    setup_cw_port(1, 5, random_ns(50), 4'b0110);
    start_timing();
    wait_quarter_phase(20);
    q0 = cw_dl.port_bf_at(0, now()) / CW_MSG_BFS;
    base = (q0 + 3) * CW_MSG_BFS;

    // Quarter q0+3 accepted, then a duplicate in a later frame
    message = message_for(0, base);
    message.note = "accepted";
    send_at('{message}, now());
    message = message_for(0, base);
    message.note = "duplicate, later frame";
    send_at('{message}, now() + 400);

    // Port 1 has Xs 1 and 2 only, so its Xs 0 quarter is a format fault
    message = message_for(1, (cw_dl.port_bf_at(1, now()) / 256 + 1) * 256);
    message.note = "Xs not selected";
    send_at('{message}, now() + 600);

    // Quarter q0+4: every format fault, then the message and its duplicate in
    // the same frame, an unknown flow and a port without a tunnel
    wait_until_quarter(q0 + 1, 20);
    list.delete();
    for (int fault = 0; fault < 7; fault++) begin
      message = message_for(0, base + 64);
      case (fault)
        0: begin message.format_byte++; message.note = "format byte"; end
        1: begin message.log2_byte = 5; message.note = "byte 11"; end
        2: begin
          repeat (4) message.data.push_back(8'hA5);
          message.note = "payload size";
        end
        3: begin message.x_override = int'((base + 64) % 256) + 8; message.note = "X not a quarter"; end
        4: begin message.z_override = 150; message.note = "Z above 149"; end
        5: begin message.flow_high = 1; message.note = "byte 4 bits 7:6"; end
        default: begin message.revision = 2; message.note = "revision"; end
      endcase
      list.push_back(message);
    end
    message = message_for(0, base + 64);
    message.note = "accepted after the faults";
    list.push_back(message);
    message = message_for(0, base + 64);
    message.note = "duplicate, same frame";
    list.push_back(message);
    message = message_for(0, base + 64);
    message.flow = 9;
    message.note = "unknown flow";
    list.push_back(message);
    message = message_for(2, base + 64);
    message.note = "port without a tunnel";
    list.push_back(message);
    send_at(list, now());

    // Early limit in quarter q0+2: q0+5 is accepted, q0+6 is early
    wait_until_quarter(q0 + 2, 24);
    message = message_for(0, (q0 + 5) * CW_MSG_BFS);
    message.note = "three quarters ahead";
    list = '{message};
    message = message_for(0, (q0 + 6) * CW_MSG_BFS);
    message.note = "four quarters ahead";
    list.push_back(message);
    send_at(list, now());

    // Quarter q0+7 one BF too late, q0+8 just in time
    wait_until_quarter(q0 + 6, 40);
    message = message_for(0, (q0 + 7) * CW_MSG_BFS);
    message.note = "one BF too late";
    send_at('{message}, cw_dl.port_start(0, (q0 + 7) * CW_MSG_BFS - 1) + 2);
    message = message_for(0, (q0 + 8) * CW_MSG_BFS);
    message.note = "just in time";
    send_at('{message}, cw_dl.port_start(0, (q0 + 8) * CW_MSG_BFS - 1) - 600);
    finish_downlink();
  endtask
endclass

// Counters and ERR_STATUS bit 30. Every quarter is supplied, the counters are
// cleared, and a run with no fault must leave bit 30 clear. One late message
// then sets it, and hfh_irq follows the mask.
class cw_counters_test extends cw_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
    check_iq = 1'b0;
  endfunction

  virtual task body();
    bit [31:0] value;
    longint a;
    hfh_cw_dl_message message;
    hfh_cw_dl_frame frame;
    setup_eth();
    setup_cw_port(0, 4, random_ns(30), 4'hF);

    // Register access
    env.regs.read(hfh_cw_map::ns_low(0), value);
    if (value != cw_cfg.ns[0][31:0])
      hfh_log::error($sformatf("CW_NS_LOW reads %08x, written %08x", value, cw_cfg.ns[0][31:0]));
    env.regs.write(hfh_cw_map::ns_low(0), 32'hFFFF_FFFF, 1'b1);
    env.regs.write(hfh_cw_map::ctrl(0), 32'h3, 1'b1);
    env.regs.read(hfh_cw_map::ctrl(0), value);
    if (value != 32'hF) hfh_log::error($sformatf("CW_CTRL reads %08x after a refused write", value));
    env.regs.read(hfh_cw_map::counter(0, 9), value, 1'b1);
    env.regs.write(hfh_cw_map::ns_low(1), 32'h0000_0007);
    env.regs.read(hfh_cw_map::ns_low(1), value);
    if (value != 32'h6) hfh_log::error($sformatf("CW_NS_LOW of port 1 reads %08x, bit 0 must read 0", value));
    env.regs.write(hfh_cw_map::ns_low(1), 32'h0);

    start_timing();
    env.regs.write(HFH_IRQ_MASK, ~(32'h1 << 30) & 32'h7FFF_FFFF);
    supply_quarters(4);

    // Quarters from here on all have a message
    wait_quarter_phase(10);
    env.regs.clear_counters();
    cw_dl.counted_from = now();
    env.regs.write(HFH_ERR_STATUS, 32'h7FFF_FFFF);
    supply_quarters(5);
    env.wait_cycles(40 * BF_CYCLES);
    env.regs.read(HFH_ERR_STATUS, value);
    if (value[30]) hfh_log::error("ERR_STATUS.CW_DL set with every quarter supplied on time");
    if (env.vif.hfh_irq !== 1'b0) hfh_log::error("hfh_irq high with no unmasked error");
    check_dl_counters();

    // One late message sets the bit
    a = cw_dl.quarter_ahead(0, now(), 1);
    message = message_for(0, a);
    message.note = "late on purpose";
    frame = cw_dl.new_frame(cw_dl.port_start(0, a - 1) + 10);
    frame.messages.push_back(message);
    cw_driver.push(frame);
    while (now() < cw_dl.port_start(0, a) + 300) env.wait_cycles(1);
    env.regs.read(HFH_ERR_STATUS, value);
    if (!value[30]) hfh_log::error("ERR_STATUS.CW_DL clear after a late control-word message");
    if (env.vif.hfh_irq !== 1'b1) hfh_log::error("hfh_irq low with ERR_STATUS.CW_DL unmasked");
    env.regs.write(HFH_ERR_STATUS, 32'h1 << 30);
    env.wait_cycles(5 * BF_CYCLES);
    env.regs.read(HFH_ERR_STATUS, value);
    if (value[30]) hfh_log::error("ERR_STATUS.CW_DL still set after its clear");
    if (env.vif.hfh_irq !== 1'b0) hfh_log::error("hfh_irq high after ERR_STATUS.CW_DL was cleared");
    finish_downlink();
  endtask
endclass

// Inputs seen at each rising edge, kept for the last few hundred cycles
class cw_edge_probe extends hfh_component;
  virtual hfh_top_if vif;
  bit                 rst_n[longint];
  bit [NUM_PORTS-1:0] bf_start[longint];
  bit                 rx_tvalid[longint];
  bit                 setup[longint];  // APB setup phase
  longint             release_cycle = -1;  // first cycle with rst_n high after a low
  longint             ctrl_access = -1;  // first access cycle of the latest CTRL write
  bit                 previous_penable;

  function new(virtual hfh_top_if vif);
    super.new("cw_edge_probe");
    this.vif = vif;
  endfunction

  virtual function void sample(longint unsigned cycle);
    longint now;
    now = longint'(cycle);
    rst_n[now] = vif.rst_n === 1'b1;
    bf_start[now] = vif.pcs_hfh_rx_bf_start & vif.pcs_hfh_rx_valid;
    rx_tvalid[now] = vif.mac_hfh_rx_tvalid === 1'b1;
    setup[now] = vif.apb_hfh_psel === 1'b1 && vif.apb_hfh_penable === 1'b0;
    if (rst_n[now] && rst_n.exists(now - 1) && !rst_n[now-1]) release_cycle = now;
    if (vif.apb_hfh_psel === 1'b1 && vif.apb_hfh_penable === 1'b1 && !previous_penable &&
        vif.apb_hfh_pwrite === 1'b1 && vif.apb_hfh_paddr == APB_ADDR_W'(HFH_CTRL))
      ctrl_access = now;
    previous_penable = vif.apb_hfh_penable === 1'b1;
    if (rst_n.exists(now - 400)) begin
      rst_n.delete(now - 400);
      bf_start.delete(now - 400);
      rx_tvalid.delete(now - 400);
      setup.delete(now - 400);
    end
  endfunction

  function void expect_edge(longint cycle, longint setup_cycle, string what);
    if (!bf_start.exists(cycle) || !setup.exists(setup_cycle)) begin
      hfh_log::error($sformatf("%s: cycle %0d not recorded", what, cycle));
      return;
    end
    if (bf_start[cycle] != '1)
      hfh_log::error($sformatf("%s: BF starts %b in cycle %0d, the first after the reset", what,
                               bf_start[cycle], cycle));
    else if (!rx_tvalid[cycle])
      hfh_log::error($sformatf("%s: no receive beat in cycle %0d", what, cycle));
    else if (!setup[setup_cycle])
      hfh_log::error($sformatf("%s: no APB setup phase in cycle %0d", what, setup_cycle));
    else
      hfh_log::info($sformatf("%s ends before cycle %0d, with BF starts, a receive beat and APB",
                              what, cycle));
  endfunction
endclass

typedef enum {
  CW_RST_N,
  CW_UL_RESET,
  CW_DL_RESET
} cw_reset_e;

// One reset alone in the middle of traffic both ways with the tunnel running
// on every port. In the first cycle after it ends every port starts a received
// BF, a control-word frame starts on the receive stream, and an APB access
// follows as early as the bus allows.
class cw_reset_test extends cw_base_test;
  cw_reset_e    kind;
  cw_edge_probe probe;
  bit           stop_supply;

  function new(hfh_env env, string name, cw_reset_e kind);
    super.new(env, name);
    this.kind = kind;
    probe = new(env.vif);
    env.add(probe);
    check_dl_capture = 1'b0;
  endfunction

  // The table goes in while the ports are disabled, so they flip at once
  // even when the links run on from before an rst_n
  task automatic configure();
    next_ring_page = 0;
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      setup_cw_port(port, 3, random_ns(25), 4'hF, 1'b0);
      setup_flows(port, 8 * port, 2, 10 + port, 3, 1 + port);
    end
    setup_table('0);
    for (int unsigned port = 0; port < NUM_PORTS; port++) enable_cw_port(port);
  endtask

  function longint next_window(longint ahead);
    longint window;
    window = longint'(env.pcs_rx[0].window_start);
    while (window < now() + ahead) window += BF_CYCLES;
    return window;
  endfunction

  task automatic wait_before(longint cycle, int offset);
    do begin
      @(negedge env.vif.clk);
      #2;
    end while (now() < cycle - offset);
    if (now() != cycle - offset)
      hfh_log::error($sformatf("aligned at cycle %0d, not %0d", now(), cycle - offset));
  endtask

  // A frame whose first beat is due in the cycle, with nothing ahead of it
  task automatic edge_frame(longint cycle, bit [47:0] destination);
    hfh_cw_dl_frame frame;
    while (!cw_driver.idle()) env.wait_cycles(1);
    frame = cw_dl.new_frame(cycle);
    frame.destination = destination;
    frame.messages.push_back(message_for(0, cw_dl.quarter_ahead(0, cycle, 3)));
    cw_driver.push(frame);
  endtask

  task automatic note_ul_reset(bit releasing);
    fork
      begin
        @(env.apb.access_phase);
        if (releasing) cw_ul.ul_reset_cleared(env.cycle);
        else cw_ul.ul_reset_set(env.cycle);
      end
    join_none
  endtask

  virtual task body();
    longint edge_cycle;
    configure();
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, 8'd10, 8'd30, 3, BEATS_BACK_TO_BACK);
    fork
      while (!stop_supply) supply_quarters(1);
    join_none
    run_bfs(200);
    supply_paused = 1'b1;

    case (kind)
      CW_UL_RESET: begin
        while (!env.mac_tx.in_frame()) env.wait_cycles(1);
        note_ul_reset(1'b0);
        env.regs.ul_reset_set();
        env.regs.ul_reset_wait_cleared();
        edge_cycle = next_window(300);
        edge_frame(edge_cycle, env.cfg.eth.local_mac);
        wait_before(edge_cycle, 3);
        note_ul_reset(1'b1);
        env.regs.ul_reset_release();
        env.regs.check_id();
        if (probe.ctrl_access != edge_cycle - 1)
          hfh_log::error($sformatf("UL_RESET released in cycle %0d, expected %0d",
                                   probe.ctrl_access, edge_cycle - 1));
        probe.expect_edge(edge_cycle, edge_cycle + 1, "UL_RESET");
      end

      CW_DL_RESET: begin
        longint set_at;
        while (!cw_driver.idle()) env.wait_cycles(1);
        set_at = now() + 2;
        cw_dl.dl_reset_set(set_at);
        env.regs.write_ctrl(env.regs.ctrl | HFH_CTRL_DL_RESET_MASK);
        run_bfs(70);
        edge_cycle = next_window(300);
        edge_frame(edge_cycle, env.cfg.eth.local_mac);
        wait_before(edge_cycle, 3);
        cw_dl.dl_reset_release(edge_cycle - 1);
        env.regs.write_ctrl(env.regs.ctrl & ~HFH_CTRL_DL_RESET_MASK);
        env.regs.check_id();
        if (probe.ctrl_access != edge_cycle - 1)
          hfh_log::error($sformatf("DL_RESET released in cycle %0d, expected %0d",
                                   probe.ctrl_access, edge_cycle - 1));
        probe.expect_edge(edge_cycle, edge_cycle + 1, "DL_RESET");
      end

      default: begin
        // The frame waiting at the edge goes to another MAC and is filtered
        while (!env.mac_tx.in_frame()) env.wait_cycles(1);
        edge_cycle = next_window(300);
        edge_frame(edge_cycle, 48'h02_00_00_00_00_01);
        wait_before(edge_cycle, 9);
        cw_cfg.clear();
        cw_ul.reset();
        cw_dl.reset(now());
        env.reset_dut(8, 1'b1);
        cw_sb.reset();
        env.wait_cycles(2);
        if (probe.release_cycle != edge_cycle)
          hfh_log::error($sformatf("rst_n released before cycle %0d, expected %0d",
                                   probe.release_cycle, edge_cycle));
        probe.expect_edge(edge_cycle, edge_cycle, "rst_n");
        env.regs.wait_pool_ready();
        foreach (expected_sequence[p]) expected_sequence[p] = -1;
        configure();
        start_timing();
      end
    endcase

    supply_paused = 1'b0;
    run_bfs(400);
    stop_supply = 1'b1;
    foreach (min_cw_sent[p]) min_cw_sent[p] = 3;
    stop_and_drain();
    finish_downlink();
  endtask
endclass
