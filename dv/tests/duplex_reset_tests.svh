// Inputs seen at each rising edge, kept for the last few hundred cycles
class duplex_edge_probe extends hfh_component;
  virtual hfh_top_if vif;
  bit rst_n[longint];
  bit [NUM_PORTS-1:0] bf_start[longint];
  bit rx_tvalid[longint];
  bit setup[longint];  // APB setup phase
  longint release_cycle = -1;  // first cycle with rst_n high after a low
  longint ctrl_access = -1;  // first access cycle of the latest CTRL write
  bit previous_penable;

  function new(virtual hfh_top_if vif);
    super.new("edge_probe");
    this.vif = vif;
  endfunction

  virtual function void sample(longint unsigned cycle);
    longint now = longint'(cycle);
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

  // Beats on every port and a receive frame in the cycle, an APB setup phase
  // in setup_cycle
  function void expect_edge(longint cycle, longint setup_cycle, string what);
    if (!bf_start.exists(cycle) || !setup.exists(setup_cycle)) begin
      hfh_log::error($sformatf("%s: cycle %0d not recorded", what, cycle));
      return;
    end
    if (bf_start[cycle] != '1)
      hfh_log::error($sformatf("%s: BF starts %b in cycle %0d, the first after the reset", what,
                               bf_start[cycle], cycle));
    else if (!rx_tvalid[cycle])
      hfh_log::error($sformatf("%s: no receive beat in cycle %0d, the first after the reset",
                               what, cycle));
    else if (!setup[setup_cycle])
      hfh_log::error($sformatf("%s: no APB setup phase in cycle %0d", what, setup_cycle));
    else
      hfh_log::info($sformatf("%s ends before cycle %0d, with BF starts, a receive beat and APB",
                              what, cycle));
  endfunction
endclass

typedef enum {
  DUPLEX_RST_N,
  DUPLEX_UL_RESET,
  DUPLEX_DL_RESET
} duplex_reset_e;

// One reset alone in the middle of traffic both ways. In the first cycle after
// it ends every port starts a received BF and a frame starts on the receive
// stream. The APB read of ID follows as early as the bus allows: in that same
// cycle after rst_n, and right after the releasing CTRL write otherwise.
class duplex_reset_test extends duplex_base_test;
  duplex_reset_e kind;
  duplex_edge_probe probe;
  dl_frame edge_frame;

  function new(hfh_env env, string name, duplex_reset_e kind);
    super.new(env, name);
    this.kind = kind;
    probe = new(env.vif);
    env.add(probe);
  endfunction

  function void setup();
    next_ring_page = 0;
    next_map = 0;
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, 5, 40 * p + 3);
    for (int f = 0; f < 8; f++) set_flow(f, f / 2, 8 + f, 3, f % 4);
    for (int f = 0; f < 8; f++) add_entry(f / 2, f);
  endfunction

  // 4 uplink flows per port, N = 2 to 16
  virtual task setup_uplink();
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      for (int unsigned i = 0; i < 4; i++) ul.setup_flow(20 + 4 * p + i, p, 10 + i, 4, i + 1);
    ul.setup_table('0);
  endtask

  // Next BF start of the aligned ports at least the given cycles ahead
  function longint next_window(longint ahead);
    longint window = longint'(env.pcs_rx[0].window_start);
    while (window < longint'(env.cycle) + ahead) window += BF_CYCLES;
    return window;
  endfunction

  // A frame for every downlink flow whose first beat is due in the cycle.
  // Frames already waiting are held back until it has started, or dropped.
  task automatic frame_at(longint cycle, bit [47:0] destination, bit for_flows,
                          bit keep_waiting);
    dl_frame waiting[$] = dl.driver.pending;
    dl.driver.hold = 1'b1;
    while (dl.driver.current != null) env.wait_cycles(1);
    dl.driver.flush();
    edge_frame = dl.model.new_frame();
    edge_frame.destination = destination;
    if (for_flows) begin
      for (int f = 0; f < 8; f++) begin
        dl_flow_setup flow = dl.model.flows[f];
        longint a = dl.time_base.port_bf_at(flow.port, cycle) + 24;
        a = a - (a % flow.n()) + flow.n();
        edge_frame.add(dl.model.new_message(f, a, traffic.next_seq[f]));
        traffic.next_seq[f] = (traffic.next_seq[f] + 1) & 'hffff;
      end
    end else begin
      edge_frame.add(dl.model.new_message(0, 1000, 0));
    end
    edge_frame.due_cycle = cycle;
    dl.driver.push(edge_frame);
    dl.driver.hold = 1'b0;
    if (!keep_waiting) return;
    fork
      begin
        while (edge_frame.first_cycle < 0 && longint'(env.cycle) < cycle + 20_000)
          env.wait_cycles(1);
        foreach (waiting[i]) dl.driver.push(waiting[i]);
      end
    join_none
  endtask

  // The call returns just after the falling edge before cycle - offset
  task automatic wait_before(longint cycle, int offset);
    do begin
      @(negedge env.vif.clk);
      #2;
    end while (longint'(env.cycle) < cycle - offset);
    if (longint'(env.cycle) != cycle - offset)
      hfh_log::error($sformatf("aligned at cycle %0d, not %0d", env.cycle, cycle - offset));
  endtask

  task automatic traffic_both(int count);
    standard_traffic(count);
    run_bfs(count / 2);
  endtask

  virtual task body();
    longint edge_cycle;
    setup();
    dl.driver.line_rate = 1'b1;
    start();
    start_uplink();
    traffic.use_enabled_flows();
    traffic_both(60);

    case (kind)
      DUPLEX_UL_RESET: begin
        while (!env.mac_tx.in_frame()) env.wait_cycles(1);
        env.regs.ul_reset_set();
        hfh_log::info($sformatf("UL_RESET set by cycle %0d", env.cycle));
        env.regs.ul_reset_wait_cleared();
        edge_cycle = next_window(300);
        frame_at(edge_cycle, dl.model.local_mac, 1'b1, 1'b1);

        // The releasing write's first access cycle is the one before the edge_cycle
        wait_before(edge_cycle, 3);
        env.regs.ul_reset_release();
        env.regs.check_id();
        if (probe.ctrl_access != edge_cycle - 1)
          hfh_log::error($sformatf("UL_RESET released in cycle %0d, expected %0d",
                                   probe.ctrl_access, edge_cycle - 1));
        probe.expect_edge(edge_cycle, edge_cycle + 1, "UL_RESET");
      end

      DUPLEX_DL_RESET: begin
        longint set_at;
        dl.driver.hold = 1'b1;
        while (dl.driver.current != null) env.wait_cycles(1);
        set_at = env.cycle + 2;
        dl.model.downlink_reset_set(set_at);
        env.regs.write_ctrl(env.regs.ctrl | HFH_CTRL_DL_RESET_MASK);
        hfh_log::info($sformatf("DL_RESET set in cycle %0d", set_at));
        run_bfs(6);
        edge_cycle = next_window(300);
        frame_at(edge_cycle, dl.model.local_mac, 1'b1, 1'b1);
        wait_before(edge_cycle, 3);
        dl.model.downlink_reset_release(edge_cycle - 1);
        env.regs.write_ctrl(env.regs.ctrl & ~HFH_CTRL_DL_RESET_MASK);
        env.regs.check_id();
        if (probe.ctrl_access != edge_cycle - 1)
          hfh_log::error($sformatf("DL_RESET released in cycle %0d, expected %0d",
                                   probe.ctrl_access, edge_cycle - 1));
        probe.expect_edge(edge_cycle, edge_cycle + 1, "DL_RESET");
      end

      default: begin
        bit [31:0] value;
        longint busy_until;

        // rst_n rises at the falling edge_cycle before the edge_cycle cycle. The frame
        // waiting then is for a flow that the reset disables.
        while (!env.mac_tx.in_frame()) env.wait_cycles(1);
        edge_cycle = next_window(300);
        frame_at(edge_cycle, 48'h0, 1'b0, 1'b0);
        wait_before(edge_cycle, 9);
        env.reset_dut(8, 1'b1);
        env.wait_cycles(2);
        if (probe.release_cycle != edge_cycle)
          hfh_log::error($sformatf("rst_n released before cycle %0d, expected %0d",
                                   probe.release_cycle, edge_cycle));
        probe.expect_edge(edge_cycle, edge_cycle, "rst_n");
        dl.model.clear();
        foreach (dl.monitors[p]) dl.monitors[p].check_from = -1;
        dl.model.load(env.cfg, 0);
        busy_until = env.cycle;
        do begin
          dl.read(HFH_STATUS, value);
          if (value & HFH_STATUS_POOL_BUSY_MASK) busy_until = env.cycle;
        end while (value & HFH_STATUS_POOL_BUSY_MASK);
        if (edge_frame.first_cycle >= 0 && edge_frame.first_cycle <= busy_until)
          dl.model.error($sformatf("frame taken in cycle %0d while the pool was busy until %0d",
                                   edge_frame.first_cycle, busy_until));

        // Both directions again from the reset state
        for (int f = 0; f < NUM_FLOWS; f++) traffic.next_seq[f] = 0;
        for (int p = 0; p < NUM_PORTS; p++) ul.expected_sequence[p] = -1;
        setup();
        start();
        traffic.use_enabled_flows();
      end
    endcase

    traffic_both(100);
    bfs = 140;
    finish_traffic();
    ul.stop_and_drain();
  endtask
endclass

// rst_n low from time 0, before the first clock edge_cycle, then light traffic
// both ways with every checker bound
class duplex_reset_at_zero_test extends duplex_reset_test;
  function new(hfh_env env, string name);
    super.new(env, name, DUPLEX_RST_N);
    env.reset_at_zero = 1'b1;
  endfunction

  virtual task body();
    setup();
    dl.driver.line_rate = 1'b1;
    start();
    start_uplink();
    traffic.use_enabled_flows();
    traffic_both(60);
    bfs = 100;
    finish_traffic();
    ul.stop_and_drain();
  endtask
endclass
