// OPTION CHANGE, DOWNLINK
// Ports 0 and 1 are each disabled under traffic, given another option and
// enabled again, while ports 2 and 3 keep playing and are checked in every
// BF. Every BF that a changed port sends after the enable is checked at the
// new option: each container holds the samples of its accepted message or
// zeros. The BFs prepared before the disable carry data, and no message
// that begins after it targets the changed port until ten BFs after the
// enable, so IQ prepared for the old option shows. A message begun before
// the disable may play zeros in its BFs after the enable, and LOST may count
// around the change.
class dl_option_change_test extends dl_base_test;
  int unsigned first_option[NUM_PORTS] = '{3, 5, 2, 7};
  int unsigned second_option[2] = '{5, 2};
  longint change_at[2];
  longint off_bfs;

  function new(hfh_env env, string name, int off_bfs);
    super.new(env, name);
    this.off_bfs = off_bfs;
    bfs = 260;
  endfunction

  virtual task body();
    longint from_cycle;
    longint to_cycle;
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, first_option[p], 0, p != 2);
    set_flow(0, 0, 12, 4, 0);
    set_flow(1, 0, 16, 3, 2);
    set_flow(2, 1, 10, 3, 1);
    set_flow(3, 1, 8, 4, 0);
    set_flow(4, 2, 14, 2, 3);
    set_flow(5, 2, 9, 5, 0);
    set_flow(6, 3, 20, 5, 0);
    set_flow(7, 3, 11, 6, 2);
    for (int f = 0; f < 8; f++) if (f / 2 != 2) add_entry(f / 2, f);
    begin
      int flows[$] = '{4, 5};
      place_flexible(2, flows);
    end

    start();
    traffic.use_enabled_flows();

    // Traffic in three spans, the changed port left out around each change
    from_cycle = env.cycle + traffic.lead_max + 4 * BF_CYCLES;
    to_cycle = from_cycle + longint'(bfs) * BF_CYCLES;
    change_at[0] = from_cycle + 60 * BF_CYCLES;
    change_at[1] = from_cycle + 150 * BF_CYCLES;
    make_span(from_cycle, change_at[0] - 4, -1);
    make_span(change_at[0] - 4, change_at[0] + (off_bfs + 10) * BF_CYCLES, 0);
    make_span(change_at[0] + (off_bfs + 10) * BF_CYCLES, change_at[1] - 4, -1);
    make_span(change_at[1] - 4, change_at[1] + (off_bfs + 10) * BF_CYCLES, 1);
    make_span(change_at[1] + (off_bfs + 10) * BF_CYCLES, to_cycle, -1);

    for (int i = 0; i < 2; i++) begin
      env.wait_until(longint'(change_at[i]));
      change_option(i, second_option[i]);
    end
    finish_traffic();
  endtask

  // Messages for groups that begin in the span, leaving one port out
  function void make_span(longint from_cycle, longint to_cycle, int skip_port);
    int all[$];
    all = traffic.flows;
    traffic.flows.delete();
    foreach (all[i]) if (dl.model.flows[all[i]].port != skip_port) traffic.flows.push_back(all[i]);
    traffic.make(from_cycle, to_cycle);
    traffic.flows = all;
  endfunction

  task automatic change_option(int port, int option);
    longint off_at;
    longint on_at;
    int unsigned ring;

    // Disable, the flows stay enabled
    off_at = env.cycle;
    dl.model.blackout(port, off_at - BF_CYCLES, off_at + 1_000_000);
    foreach (dl.model.flows[f])
      if (dl.model.flows[f].enable && dl.model.flows[f].port == port && dl.model.lost_counting[f])
        dl.model.pause_lost(f, off_at - 2 * BF_CYCLES, off_at - 2 * BF_CYCLES,
                            off_at + (off_bfs + 8) * BF_CYCLES);
    env.regs.write(HFH_PORT_CTRL(port), (32'(0) << HFH_PORT_CTRL_ENABLE_SHIFT) |
                                        (32'(env.cfg.port[port].option) << HFH_PORT_CTRL_OPTION_SHIFT));
    env.regs.port_on[port] = 1'b0;
    env.cfg.port[port].enable = 1'b0;
    dl.model.ports[port].enable = 1'b0;
    dl.model.port_switched(port, off_at);
    run_bfs(int'(off_bfs));

    // New option and a ring for it, then enable
    ring = hfh_reg_helper::ring_bfs(option, ring_least);
    env.regs.write(HFH_UL_RING(port), (32'(next_ring_page) << HFH_UL_RING_BASE_SHIFT) |
                                      (32'(ring) << HFH_UL_RING_BFS_SHIFT));
    env.cfg.port[port].ul_ring_base = PAGE_W'(next_ring_page);
    env.cfg.port[port].ul_ring_bfs = UL_RING_W'(ring);
    next_ring_page += hfh_reg_helper::ring_pages(option, ring);
    env.cfg.port[port].option = OPTION_W'(option);
    env.cfg.port[port].enable = 1'b1;
    dl.model.ports[port].option = option;
    dl.model.ports[port].enable = 1'b1;
    env.regs.write(HFH_PORT_CTRL(port), (32'(1) << HFH_PORT_CTRL_ENABLE_SHIFT) |
                                        (32'(option) << HFH_PORT_CTRL_OPTION_SHIFT));
    env.regs.port_on[port] = 1'b1;
    on_at = env.cycle;
    dl.model.port_switched(port, on_at);

    // Every BF that starts after the enable is checked at the new option
    foreach (dl.model.blackout_from[port][i])
      if (dl.model.blackout_from[port][i] == off_at - BF_CYCLES) dl.model.blackout_until[port][i] = on_at;
    dl.model.zero_ok_from[port] = on_at;
    dl.model.zero_ok_until[port] = on_at + 6 * BF_CYCLES;
    dl.monitors[port].previous_bf = -1;
    dl.monitors[port].active = 1'b0;
    hfh_log::info($sformatf("port %0d off in cycle %0d, on at option %0d in cycle %0d", port,
                            off_at, option, on_at));
  endtask
endclass

// PORT OFF FOR MORE THAN A LAP
// Port 0 is disabled with messages of its flows stored up to 110 BFs ahead,
// stays off for 300 BFs and is enabled again at another option. The stored
// messages are discarded and count LOST. The ring slots they held come round
// in the BFs after the enable, where every container must hold its own BF's
// message or zeros, and the new messages for those slots must be accepted.
class dl_port_off_long_test extends dl_option_change_test;
  function new(hfh_env env, string name);
    super.new(env, name, 300);
  endfunction

  virtual task body();
    longint from_cycle;
    longint resume_cycle;
    longint to_cycle;
    longint lead_min;
    longint lead_max;
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, first_option[p], 0, p != 2);
    set_flow(0, 0, 12, 4, 0);
    set_flow(1, 0, 16, 3, 2);
    set_flow(2, 1, 10, 3, 1);
    set_flow(3, 1, 8, 4, 0);
    set_flow(4, 2, 14, 2, 3);
    set_flow(5, 2, 9, 5, 0);
    set_flow(6, 3, 20, 5, 0);
    set_flow(7, 3, 11, 6, 2);
    for (int f = 0; f < 8; f++) if (f / 2 != 2) add_entry(f / 2, f);
    begin
      int flows[$] = '{4, 5};
      place_flexible(2, flows);
    end

    start();
    traffic.use_enabled_flows();
    lead_min = traffic.lead_min;
    lead_max = traffic.lead_max;

    // Port 0's messages for the 110 BFs after the disable all arrive before it
    from_cycle = env.cycle + lead_max + 4 * BF_CYCLES;
    change_at[0] = from_cycle + 150 * BF_CYCLES;
    resume_cycle = change_at[0] + (off_bfs + 10) * BF_CYCLES + lead_max;
    to_cycle = resume_cycle + 120 * BF_CYCLES;
    bfs = int'((to_cycle - env.cycle) / BF_CYCLES);
    make_span(from_cycle, change_at[0] - 4, -1);
    make_span(change_at[0] - 4, to_cycle, 0);
    traffic.lead_min = 120 * BF_CYCLES;
    traffic.lead_max = 120 * BF_CYCLES;
    make_port(change_at[0] - 4, change_at[0] + 110 * BF_CYCLES, 0);
    traffic.lead_min = lead_min;
    traffic.lead_max = lead_max;
    make_port(resume_cycle, to_cycle, 0);

    env.wait_until(longint'(change_at[0]));
    change_option(0, second_option[0]);
    finish_traffic();
  endtask

  // Messages for groups of one port that begin in the span
  function void make_port(longint from_cycle, longint to_cycle, int port);
    int all[$];
    all = traffic.flows;
    traffic.flows.delete();
    foreach (all[i]) if (dl.model.flows[all[i]].port == port) traffic.flows.push_back(all[i]);
    traffic.make(from_cycle, to_cycle);
    traffic.flows = all;
  endfunction
endclass
