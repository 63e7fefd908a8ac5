// Port disable and enable with messages near the window edges
class dl_reenable_test extends dl_base_test;
  hfh_rng draw;
  int port = 0;  // the port switched off and on
  int port_flows[$];
  int write_cycles = 3;  // call of an APB write to its end

  // Probes and the outcome each must have
  dl_message must_play[$];  // ACCEPTED, and seen in its own BF
  dl_message must_late[$];
  dl_message must_early[$];
  dl_message must_vanish[$];  // ACCEPTED while the port is off, never seen
  dl_frame probe_frames[$];
  bit taken[longint];  // group keys of probes

  // Traffic made so far, by the begin cycle of its groups
  longint made_port;
  longint made_other;
  bit own_traffic = 1'b1;  // the switched port gets traffic between rounds
  int rounds_done;

  function new(hfh_env env, string name);
    super.new(env, name);
    draw = new(env.seed, 341);
  endfunction

  virtual task body();
    case (name)
      "dl_reenable_window": window_test();
      "dl_reenable_many": many_test();
      "dl_reenable_stale": stale_test();
      "dl_reenable_pages": pages_test();
      "dl_reenable_option": option_test();
      default: dl.model.error($sformatf("test %s has no variant", name));
    endcase
  endtask

  function longint now();
    return longint'(env.cycle);
  endfunction

  // SETUP
  // Port 0 at option 3 with flows 0 (N = 1) and 1 (N = 8), port 1 at option
  // 2 with two flows that carry traffic throughout
  function void two_ports();
    set_eth();
    set_port(0, 3, longint'(draw.range(0, 40)) * BF_CYCLES + longint'(draw.range(0, 86)));
    set_port(1, 2, longint'(draw.range(0, 40)) * BF_CYCLES + longint'(draw.range(0, 86)));
    set_flow(0, 0, 15, 2, 0);
    set_flow(1, 0, 15, 2, 3);
    set_flow(2, 1, 12, 3, 1);
    set_flow(3, 1, 9, 4, 2);
    for (int f = 0; f < 4; f++) add_entry(f / 2, f);
  endfunction

  task automatic begin_run();
    traffic.lead_min = 10 * BF_CYCLES;
    traffic.lead_max = 40 * BF_CYCLES;
    start();
    traffic.use_enabled_flows();
    foreach (traffic.flows[i])
      if (dl.model.flows[traffic.flows[i]].port == port) port_flows.push_back(traffic.flows[i]);
    made_port = now() + traffic.lead_max + 4 * BF_CYCLES;
    made_other = made_port;
  endtask

  // TRAFFIC
  // Groups that begin up to until_cycle, for the switched port's flows or
  // for the others
  function void make_traffic(bit switched, longint until_cycle);
    int all[$] = traffic.flows;
    longint from_cycle = switched ? made_port : made_other;
    if (from_cycle < now() + traffic.lead_max + 2 * BF_CYCLES)
      from_cycle = now() + traffic.lead_max + 2 * BF_CYCLES;
    if (until_cycle <= from_cycle) return;
    traffic.flows.delete();
    foreach (all[i]) if ((dl.model.flows[all[i]].port == port) == switched) traffic.flows.push_back(all[i]);
    traffic.make(from_cycle, until_cycle);
    traffic.flows = all;
    if (switched) made_port = until_cycle;
    else made_other = until_cycle;
  endfunction

  // PLACEMENT
  // Cycle phase cycles into the port's first BF that starts after not_before
  function longint phase_cycle(longint not_before, int phase);
    longint bf = dl.time_base.port_bf_at(port, not_before) + 1;
    return dl.time_base.port_start(port, bf) + phase;
  endfunction

  function longint page_slot(int flow, longint abs_bf);
    dl_flow_setup setup = dl.model.flows[flow];
    return (dl.model.ring_position(setup, abs_bf) % setup.ring_bytes()) / PAGE_BYTES;
  endfunction

  // As phase_cycle, in a BF T such that a page slot of the port's first
  // flow begins after T + 3 and by T + off_bfs - 1. A swept position left
  // at T then lies a page slot behind the one of the enable.
  function longint crossing_cycle(longint not_before, int off_bfs, int phase);
    longint bf = dl.time_base.port_bf_at(port, not_before) + 1;
    while (page_slot(port_flows[0], bf + 3) == page_slot(port_flows[0], bf + off_bfs - 1)) bf++;
    return dl.time_base.port_start(port, bf) + phase;
  endfunction

  function string place(longint cycle);
    longint bf = dl.time_base.port_bf_at(port, cycle);
    return $sformatf("%0d cycles into BF %0d/%0d/%0d", cycle - dl.time_base.port_start(port, bf),
                     dl_abs_rfn(bf), dl_abs_z(bf), dl_abs_x(bf));
  endfunction

  // Traffic for the round and quiet spans around its writes. The switched
  // port sends nothing near either write, and near the enable the line
  // carries the probes alone.
  function void plan_round(longint off_target, longint on_target, bit own_after);
    traffic.add_quiet(off_target - 400, off_target + 100, port);
    traffic.add_quiet(on_target - 400, on_target + 600, port);
    traffic.add_quiet(on_target - 40, on_target + 460, -1);
    make_traffic(1'b0, on_target + 30 * BF_CYCLES);
    if (own_traffic) make_traffic(1'b1, own_after ? on_target : off_target);
  endfunction

  // PORT WRITES
  task automatic write_port_ctrl(bit enable, int option, output longint ended);
    env.regs.write(HFH_PORT_CTRL(port), (32'(enable) << HFH_PORT_CTRL_ENABLE_SHIFT) |
                                        (32'(option) << HFH_PORT_CTRL_OPTION_SHIFT));
    ended = now();
    env.regs.port_on[port] = enable;
    env.cfg.port[port].enable = enable;
  endtask

  // Disable, the flows stay enabled. LOST of the BFs begun last is uncertain.
  task automatic switch_off(output longint at);
    write_port_ctrl(1'b0, int'(env.cfg.port[port].option), at);
    dl.model.ports[port].enable = 1'b0;
    dl.model.port_switched(port, at);
    foreach (port_flows[i]) begin
      int f = port_flows[i];
      if (dl.model.lost_counting[f])
        dl.model.pause_lost(f, at - 2 * BF_CYCLES, at - 2 * BF_CYCLES, 64'h7fff_ffff_ffff_ffff);
    end
  endtask

  // Enable, at another option when option differs from the present one. The
  // first two BFs carry zero IQ, and LOST is sure from the third.
  task automatic switch_on(int option, output longint at);
    longint first;
    if (option != int'(env.cfg.port[port].option)) begin
      int unsigned ring = hfh_reg_helper::ring_bfs(option, ring_least);
      env.regs.write(HFH_UL_RING(port), (32'(next_ring_page) << HFH_UL_RING_BASE_SHIFT) |
                                        (32'(ring) << HFH_UL_RING_BFS_SHIFT));
      env.cfg.port[port].ul_ring_base = PAGE_W'(next_ring_page);
      env.cfg.port[port].ul_ring_bfs = UL_RING_W'(ring);
      next_ring_page += hfh_reg_helper::ring_pages(option, ring);
      env.cfg.port[port].option = OPTION_W'(option);
    end
    dl.model.ports[port].option = option;
    dl.model.ports[port].enable = 1'b1;
    write_port_ctrl(1'b1, option, at);
    dl.model.port_switched(port, at);
    first = dl.time_base.port_bf_at(port, at) + 1;
    dl.model.zero_ok_from[port] = at;
    dl.model.zero_ok_until[port] = dl.time_base.port_start(port, first + 1) + 2;
    dl.monitors[port].previous_bf = -1;
    dl.monitors[port].active = 1'b0;
    foreach (port_flows[i]) dl.model.lost_from_definite[port_flows[i]] = at + 3 * BF_CYCLES;
  endtask

  // FLOW_BUSY
  // Read every flow of the port until its FLOW_BUSY reads clear. A read
  // that begins past the limit and still finds the bit set is an error. From
  // the cycle after the last read the model takes every commit as counted.
  task automatic wait_free(longint event_at, longint bound, output longint free_at);
    wait_free_by(event_at, event_at + 1 + bound + dl.model.busy_slack, free_at);
  endtask

  task automatic wait_free_by(longint event_at, longint limit, output longint free_at);
    foreach (port_flows[i]) begin
      bit [31:0] value;
      bit reported;
      do begin
        longint began = now();
        dl.read(HFH_DL_FLOW(port_flows[i]), value);
        if ((value & HFH_FLOW_BUSY_MASK) != 0 && began > limit && !reported) begin
          dl.model.error($sformatf("FLOW_BUSY of flow %0d still set %0d cycles after the write, limit %0d",
                                   port_flows[i], began - event_at, limit - event_at));
          reported = 1'b1;
        end
      end while ((value & HFH_FLOW_BUSY_MASK) != 0 && now() - event_at < 50_000);
    end
    free_at = now() + 1;
    if (dl.model.switch_busy[port].size() != 0 && dl.model.switch_busy[port][$] > free_at)
      dl.model.switch_busy[port][$] = free_at;
  endtask

  // PLANNED JUDGEMENT
  // The model's check of a message alone in a frame with these cycles
  function dl_check_e planned(dl_message message, longint first_cycle, longint tlast, bit early);
    dl_frame probe = new(-1);
    probe.first_cycle = first_cycle;
    probe.last_cycle = tlast;
    return early ? dl.model.early_check(message, probe) : dl.model.late_check(message, probe);
  endfunction

  function dl_message sketch(int flow, longint abs_bf);
    dl_message message = new(-1);
    message.flow = flow;
    message.port = dl.model.flows[flow].port;
    message.abs_bf = abs_bf;
    message.data = new[dl.model.flows[flow].data_bytes()];
    return message;
  endfunction

  // First BF that the model is sure to accept in such a frame and the last
  // one before the early limit, -1 when there is none
  function void sure_span(int flow, longint first_cycle, longint tlast, output longint low,
                          output longint high);
    int n = dl.model.flows[flow].n();
    longint a = dl.time_base.port_bf_at(port, tlast) + 1;
    a = ((a + n - 1) / n) * n;
    low = -1;
    high = -1;
    for (int i = 0; i < 512; i++, a += n) begin
      dl_message message = sketch(flow, a);
      dl_check_e late = planned(message, first_cycle, tlast, 1'b0);
      dl_check_e early = planned(message, first_cycle, tlast, 1'b1);
      if (late == DL_CHECK_NO && early == DL_CHECK_NO) begin
        if (low < 0) low = a;
        high = a;
      end
      if (early == DL_CHECK_YES || (low >= 0 && early != DL_CHECK_NO)) break;
    end
  endfunction

  // A slot of the flow in [low, high] that no probe has taken, searched from
  // one end, -1 when all are taken
  function longint free_slot(int flow, longint low, longint high, bit from_top);
    int n = dl.model.flows[flow].n();
    if (low < 0) return -1;
    for (longint a = from_top ? high : low; a >= low && a <= high; a += from_top ? -n : n)
      if (!taken.exists(dl.model.group_key(flow, a))) return a;
    return -1;
  endfunction

  function dl_message probe(int flow, longint abs_bf);
    dl_message message = dl.model.new_message(flow, abs_bf, traffic.next_seq[flow]);
    traffic.next_seq[flow] = (traffic.next_seq[flow] + 1) & 'hffff;
    taken[dl.model.group_key(flow, abs_bf)] = 1'b1;
    traffic.reserved[dl.model.group_key(flow, abs_bf)] = 1'b1;
    return message;
  endfunction

  // One frame of probes starting in the next cycle. Returns the cycle from
  // which the next frame finds the ingress FIFO empty.
  task automatic send_probes(dl_message made[$], output longint next_free);
    dl_frame frame;
    if (made.size() == 0) begin
      next_free = now() + 1;
      return;
    end
    while (!line_clear()) env.wait_cycles(1);
    frame = frame_of(made, now() + 1);
    dl.driver.push(frame);
    probe_frames.push_back(frame);
    next_free = now() + 1 + 3 * longint'(frame.beats()) + 34;
  endtask

  // A frame due in the next cycle starts then and finds the ingress FIFO
  // empty, as far as the driver can tell
  function bit line_clear();
    if (dl.driver.current != null) return 1'b0;
    if (dl.driver.pending.size() != 0 && dl.driver.pending[0].due_cycle <= now() + 1) return 1'b0;
    return now() + 1 >= dl.driver.previous_tlast + 2 * dl.driver.previous_beats + 33;
  endfunction

  // WINDOW PROBES
  // From the cycle FLOW_BUSY reads clear until until_cycle, frames of
  // messages that the model is sure to accept, from the first BF past the
  // late bound to the last before the early limit. With every_kind each
  // flow gets its first, last and a middle slot in every frame, otherwise
  // one of them in turn.
  task automatic window_probes(longint until_cycle, bit every_kind);
    int index = 0;
    while (now() < until_cycle) begin
      dl_message made[$];
      longint next_free;
      longint first_cycle;
      longint tlast;
      while (!line_clear()) env.wait_cycles(1);
      first_cycle = now() + 1;
      tlast = now() + 48;
      foreach (port_flows[i]) begin
        int f = port_flows[i];
        longint low;
        longint high;
        sure_span(f, first_cycle, tlast, low, high);
        if (low < 0) begin
          dl.model.error($sformatf("flow %0d has no slot sure to be accepted at cycle %0d", f, now()));
          continue;
        end
        for (int kind = 0; kind < 3; kind++) begin
          longint a = -1;
          if (!every_kind && kind != (i + index) % 3) continue;
          case (kind)
            0: a = free_slot(f, low, high, 1'b0);
            1: a = free_slot(f, low, high, 1'b1);
            default: begin
              int n = dl.model.flows[f].n();
              int slots = int'((high - low) / n);
              if (slots >= 2) a = free_slot(f, low + n * longint'(draw.range(1, slots - 1)), high, 1'b0);
            end
          endcase
          if (a < 0) continue;
          made.push_back(probe(f, a));
          must_play.push_back(made[$]);
        end
        if (index == 0 && i == 0)
          hfh_log::info($sformatf("flow %0d at cycle %0d: sure from P+%0d to P+%0d", f, now(),
                                  low - dl.time_base.port_bf_at(port, now()) - 3,
                                  high - dl.time_base.port_bf_at(port, now()) - 3));
      end
      send_probes(made, next_free);
      index++;
      env.wait_until(next_free);
    end
  endtask

  // ROUNDS
  // The next disable comes once every window probe has played
  function longint after_probes();
    longint last = now() + 50 * BF_CYCLES;
    foreach (must_play[i]) begin
      longint done = dl.time_base.port_start(port, must_play[i].abs_bf + must_play[i].n()) +
          2 * BF_CYCLES;
      if (done > last) last = done;
    end
    return last;
  endfunction

  // Disable 20 to 60 cycles into a BF of the port, enable off_bfs BFs later
  // 8 to 24 cycles into a BF, so the first BF after it starts 63 to 79
  // cycles later, then probe the window until 320 cycles after the enable
  // and at least 200 after FLOW_BUSY reads clear
  task automatic window_round(int off_bfs, int option, bit every_kind, bit crossing = 1'b0);
    longint off_target = crossing ?
        crossing_cycle(after_probes(), off_bfs, int'(draw.range(20, 60))) :
        phase_cycle(after_probes(), int'(draw.range(20, 60)));
    longint on_target = phase_cycle(off_target + longint'(off_bfs - 1) * BF_CYCLES,
                                    int'(draw.range(8, 24)));
    longint off_at;
    longint on_at;
    longint free_at;
    longint bound = dl.model.busy_bound(port);
    plan_round(off_target, on_target, 1'b1);

    env.wait_until(off_target - write_cycles);
    switch_off(off_at);
    hfh_log::info($sformatf("round %0d: port %0d off in cycle %0d, %s", rounds_done, port,
                            off_at, place(off_at)));
    wait_free(off_at, bound, free_at);

    env.wait_until(on_target - write_cycles);
    switch_on(option, on_at);
    wait_free(on_at, bound, free_at);
    hfh_log::info($sformatf("round %0d: port %0d on at option %0d in cycle %0d, %s, %0d BFs off, flows free %0d cycles later",
                            rounds_done, port, option, on_at, place(on_at),
                            dl.time_base.port_bf_at(port, on_at) - dl.time_base.port_bf_at(port, off_at),
                            free_at - on_at));
    window_probes(free_at + 200 > on_at + 320 ? free_at + 200 : on_at + 320, every_kind);
    rounds_done++;
  endtask

  // Window rounds: a few BFs off and more than a lap off, twice each
  task automatic window_test();
    two_ports();
    begin_run();
    window_round(int'(draw.range(2, 8)), 3, 1'b1);
    window_round(int'(draw.range(257, 300)), 3, 1'b1);
    window_round(int'(draw.range(5, 8)), 3, 1'b1, 1'b1);
    window_round(int'(draw.range(257, 300)), 3, 1'b1);
    make_traffic(1'b0, now() + 180 * BF_CYCLES);
    make_traffic(1'b1, now() + 180 * BF_CYCLES);
    bfs = 180;
    finish_traffic();
  endtask

  // Four option-9 ports of 16 flows (N = 8). Port 0's flows have w = 15 and
  // k = 2, the others carry full 180-bit containers throughout.
  task automatic many_test();
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++)
      set_port(p, 9, longint'(draw.range(0, 40)) * BF_CYCLES + longint'(draw.range(0, 86)));
    for (int f = 0; f < NUM_FLOWS; f++) begin
      if (f < 16) set_flow(f, 0, 15, 2, 3);
      else set_flow(f, f / 16, 15, 6, 3);
      add_entry(f / 16, f);
    end
    begin_run();
    window_round(int'(draw.range(5, 8)), 9, 1'b0, 1'b1);
    window_round(int'(draw.range(257, 300)), 9, 1'b0);
    make_traffic(1'b0, now() + 170 * BF_CYCLES);
    make_traffic(1'b1, now() + 170 * BF_CYCLES);
    bfs = 170;
    finish_traffic();
  endtask

  // Option 3 to 5 after a few BFs off, then 5 to 2 after more than a lap
  task automatic option_test();
    two_ports();
    begin_run();
    window_round(int'(draw.range(5, 8)), 5, 1'b1, 1'b1);
    window_round(int'(draw.range(257, 300)), 2, 1'b1);
    make_traffic(1'b0, now() + 180 * BF_CYCLES);
    make_traffic(1'b1, now() + 180 * BF_CYCLES);
    bfs = 180;
    finish_traffic();
  endtask

  // STALE POSITION
  // Messages sent while the port is off, for BFs that the kept play
  // position is sure to accept and one sure to be early. The accepted ones
  // are discarded by the enable and must never play.
  task automatic off_probes();
    dl_message made[$];
    longint next_free;
    longint first_cycle;
    longint tlast;
    int off = dl.model.off_from[port].size() - 1;
    longint low = dl.model.frozen_hi[port][off];
    while (!line_clear()) env.wait_cycles(1);
    first_cycle = now() + 1;
    tlast = now() + 48;
    foreach (port_flows[i]) begin
      int f = port_flows[i];
      int n = dl.model.flows[f].n();
      longint slots[$];
      longint early = -1;
      for (longint a = ((low + n - 1) / n) * n; a < low + 512; a += n) begin
        dl_message message = sketch(f, a);
        dl_check_e late = planned(message, first_cycle, tlast, 1'b0);
        dl_check_e early_check = planned(message, first_cycle, tlast, 1'b1);
        if (late == DL_CHECK_NO && early_check == DL_CHECK_NO && !taken.exists(dl.model.group_key(f, a)))
          slots.push_back(a);
        if (early_check == DL_CHECK_YES) begin
          early = a;
          break;
        end
      end
      for (int count = 0; count < 6 && slots.size() != 0; count++) begin
        int pick = (count == 0) ? 0 : (count == 1) ? slots.size() - 1 :
            int'(draw.range(0, slots.size() - 1));
        made.push_back(probe(f, slots[pick]));
        must_vanish.push_back(made[$]);
        slots.delete(pick);
      end
      if (early >= 0 && !taken.exists(dl.model.group_key(f, early))) begin
        made.push_back(probe(f, early));
        must_early.push_back(made[$]);
      end
    end
    send_probes(made, next_free);
    env.wait_until(next_free);
  endtask

  // Between the enable and the port's first BF, messages for BFs from the
  // kept play position to the new one. The old position would accept them,
  // the new numbering finds them late.
  task automatic stale_probes(longint first_start);
    int off = dl.model.off_from[port].size() - 1;
    longint low = dl.model.frozen_lo[port][off];
    longint high = dl.model.frozen_hi[port][off];
    while (now() + 24 < first_start) begin
      dl_message made[$];
      longint next_free;
      longint first_cycle;
      longint tlast;
      while (!line_clear()) env.wait_cycles(1);
      first_cycle = now() + 1;
      tlast = now() + 20;
      foreach (port_flows[i]) begin
        int f = port_flows[i];
        int n = dl.model.flows[f].n();
        longint slots[$];
        for (longint a = ((high + n - 1) / n) * n; ; a += n) begin
          dl_message message = sketch(f, a);
          if (planned(message, first_cycle, tlast, 1'b0) != DL_CHECK_YES) break;
          if (dl.model.frozen_early(message, low, high) != DL_CHECK_NO) break;
          if (!taken.exists(dl.model.group_key(f, a))) slots.push_back(a);
        end
        for (int count = 0; count < 3 && slots.size() != 0; count++) begin
          int pick = int'(draw.range(0, slots.size() - 1));
          made.push_back(probe(f, slots[pick]));
          must_late.push_back(made[$]);
          slots.delete(pick);
        end
      end
      send_probes(made, next_free);
      if (made.size() == 0) break;
      env.wait_until(next_free);
    end
  endtask

  task automatic stale_round(int off_bfs);
    longint off_target = phase_cycle(now() + 50 * BF_CYCLES, int'(draw.range(20, 60)));
    longint on_target = phase_cycle(off_target + longint'(off_bfs - 1) * BF_CYCLES,
                                    int'(draw.range(8, 16)));
    longint off_at;
    longint on_at;
    longint free_at;
    longint first_start;
    longint bound = dl.model.busy_bound(port);
    plan_round(off_target, on_target, 1'b0);

    env.wait_until(off_target - write_cycles);
    switch_off(off_at);
    wait_free(off_at, bound, free_at);
    off_probes();
    if (off_bfs > 100) begin
      env.wait_until(on_target - 60 * BF_CYCLES);
      off_probes();
    end

    env.wait_until(on_target - write_cycles);
    switch_on(int'(env.cfg.port[port].option), on_at);
    first_start = dl.time_base.port_start(port, dl.time_base.port_bf_at(port, on_at) + 1);
    hfh_log::info($sformatf("round %0d: port %0d off in cycle %0d (%s), on in cycle %0d (%s), kept P %0d BFs behind, first BF in cycle %0d",
                            rounds_done, port, off_at, place(off_at), on_at, place(on_at),
                            dl.time_base.port_bf_at(port, on_at) + 3 - dl.model.frozen_hi[port][$],
                            first_start));
    env.wait_until(on_at + dl.model.switch_margin + 1);
    stale_probes(first_start);
    wait_free(on_at, bound, free_at);
    rounds_done++;
  endtask

  // The port gets no traffic after its first disable, so every sample it
  // sends from then on is an error. The run goes a lap past the last
  // enable, where every slot of a stale probe comes round again.
  task automatic stale_test();
    two_ports();
    begin_run();
    stale_round(int'(draw.range(270, 300)));
    own_traffic = 1'b0;
    stale_round(int'(draw.range(12, 16)));
    stale_round(int'(draw.range(3, 5)));
    make_traffic(1'b0, now() + 280 * BF_CYCLES);
    bfs = 280;
    finish_traffic();
    env.wait_until(dl.model.switch_at[port][$] + (256 + 16) * BF_CYCLES);
  endtask

  // PAGES
  int pool_size;

  task automatic expect_free(int wanted, string when);
    bit [31:0] value;
    dl.read(HFH_FREE_PAGES, value);
    value &= HFH_FREE_PAGES_COUNT_MASK;
    if (int'(value) != wanted)
      dl.model.error($sformatf("FREE_PAGES reads %0d %s, expected %0d", value, when, wanted));
    else hfh_log::info($sformatf("FREE_PAGES %0d %s", value, when));
  endtask

  // Pages that the given messages occupy, one per page slot of each flow
  function int pages_of(dl_message list[$]);
    bit held[longint];
    foreach (list[i]) begin
      dl_flow_setup flow = dl.model.flows[list[i].flow];
      longint first = (dl_abs_x(list[i].abs_bf) / flow.n()) * flow.slot_bytes;
      longint last = first + list[i].data.size() - 1;
      for (longint j = first / PAGE_BYTES; j <= last / PAGE_BYTES; j++)
        held[(longint'(list[i].flow) << 16) | j] = 1'b1;
    end
    return held.size();
  endfunction

  // A disable at any phase of the BF with the port's messages stored, a few
  // messages judged against the kept position while off, and an enable.
  // Every stored page is freed by each write.
  task automatic pages_round(int off_bfs);
    longint off_target = phase_cycle(now() + 50 * BF_CYCLES, int'(draw.range(0, 86)));
    longint on_target = phase_cycle(off_target + longint'(off_bfs - 1) * BF_CYCLES,
                                    int'(draw.range(0, 86)));
    longint off_at;
    longint on_at;
    longint free_at;
    longint bound = dl.model.busy_bound(port);
    int vanish_from = must_vanish.size();
    dl_message stored[$];
    plan_round(off_target, on_target, 1'b0);

    env.wait_until(off_target - write_cycles);
    switch_off(off_at);
    wait_free(off_at, bound, free_at);
    expect_free(pool_size, $sformatf("after disable %0d (%s)", rounds_done, place(off_at)));

    off_probes();
    env.wait_cycles(300);
    for (int i = vanish_from; i < must_vanish.size(); i++)
      if (must_vanish[i].mask == (dl_mask_t'(1) << DL_ACCEPTED)) stored.push_back(must_vanish[i]);
    expect_free(pool_size - pages_of(stored), $sformatf("with %0d messages stored while off",
                                                        stored.size()));

    env.wait_until(on_target - write_cycles);
    switch_on(int'(env.cfg.port[port].option), on_at);
    wait_free(on_at, bound, free_at);
    expect_free(pool_size, $sformatf("after enable %0d (%s)", rounds_done, place(on_at)));
    rounds_done++;
  endtask

  // TX_OFFSET moves the numbering by 5 to 40 BFs either way, and the port is
  // disabled delay cycles after the write ends, inside the hold of the new
  // numbering or of FLOW_BUSY. Both discards must be done within the sum
  // of their bounds.
  task automatic renumber_round(int delay);
    longint target = phase_cycle(now() + 50 * BF_CYCLES, int'(draw.range(0, 86)));
    longint offset = dl.time_base.tx_offset[port];
    longint jump = longint'(draw.range(5, 40)) * BF_CYCLES + longint'(draw.range(0, 86));
    longint value = (draw.chance(50) && offset >= jump) ? offset - jump : offset + jump;
    longint bound = dl.model.busy_bound(port);
    longint at;
    longint ended;
    longint off_at;
    longint on_at;
    longint free_at;
    plan_round(target, target + 5 * BF_CYCLES, 1'b0);

    env.wait_until(target - write_cycles);
    at = now();
    dl.model.renumber(port, at);
    env.cfg.port[port].tx_offset = TX_OFFSET_W'(value);
    dl.time_base.tx_offset[port] = value;
    dl.model.ports[port].tx_offset = value;
    env.regs.write(HFH_TX_OFFSET(port), 32'(value));
    ended = now();
    if (delay > 0) env.wait_cycles(delay);
    switch_off(off_at);

    // Back to back, the second discard may wait for the first
    wait_free_by(ended, dl.model.busy_slack + 1 +
                 ((off_at + bound > ended + 2 * bound) ? off_at + bound : ended + 2 * bound), free_at);
    hfh_log::info($sformatf("round %0d: TX_OFFSET of port %0d from %0d to %0d, write ends in cycle %0d, disable %0d cycles later",
                            rounds_done, port, offset, value, ended, off_at - ended));
    expect_free(pool_size, $sformatf("after the disable %0d cycles after TX_OFFSET", off_at - ended));

    env.wait_until(phase_cycle(target + 4 * BF_CYCLES, int'(draw.range(0, 86))) - write_cycles);
    switch_on(int'(env.cfg.port[port].option), on_at);
    wait_free(on_at, bound, free_at);
    expect_free(pool_size, $sformatf("after enable %0d (%s)", rounds_done, place(on_at)));
    rounds_done++;
  endtask

  // Port 0 at option 2 with flows of N = 1, 8 and 4 under traffic. Port 1
  // has an enabled flow in its table that gets no message, so every page in
  // use belongs to port 0.
  task automatic pages_test();
    int delays[3] = '{0, int'(draw.range(8, 30)), int'(draw.range(34, 90))};
    longint off_at;
    longint free_at;
    set_eth();
    set_port(0, 2, longint'(draw.range(0, 40)) * BF_CYCLES + longint'(draw.range(0, 86)));
    set_port(1, 2, longint'(draw.range(0, 40)) * BF_CYCLES + longint'(draw.range(0, 86)));
    set_flow(0, 0, 15, 2, 0);
    set_flow(1, 0, 15, 2, 3);
    set_flow(2, 0, 8, 1, 2);
    set_flow(3, 1, 10, 2, 1);
    for (int f = 0; f < 4; f++) add_entry(f / 3, f);
    begin_run();
    traffic.flows = port_flows;
    pool_size = NUM_PAGES - 136;
    if (dl.pool_pages != pool_size)
      dl.model.error($sformatf("%0d pool pages after initialization, expected %0d", dl.pool_pages,
                               pool_size));

    pages_round(int'(draw.range(2, 6)));
    pages_round(int'(draw.range(2, 6)));
    pages_round(int'(draw.range(260, 280)));
    foreach (delays[i]) renumber_round(delays[i]);
    pages_round(int'(draw.range(2, 6)));

    // Off with messages stored, then every flow disabled. The line is held
    // first, because a message accepted while off would take a page.
    make_traffic(1'b1, now() + 60 * BF_CYCLES);
    run_bfs(30);
    dl.driver.hold = 1'b1;
    while (dl.driver.current != null) env.wait_cycles(1);
    dl.driver.flush();
    env.wait_cycles(dl.model.commit_cycles + 20);
    switch_off(off_at);
    wait_free(off_at, dl.model.busy_bound(port), free_at);
    expect_free(pool_size, "after the last disable");
    foreach (dl.model.flows[f]) begin
      longint at;
      if (!dl.model.flows[f].enable) continue;
      at = now();
      dl.model.flow_disabled(f, at);
      dl.disable_flow(f);
    end
    expect_free(pool_size, "with every flow disabled");
    bfs = 20;
  endtask

  // CHECKS
  function void expect_outcome(dl_message list[$], dl_outcome_e outcome, string what);
    foreach (list[i]) begin
      if (list[i].mask != (dl_mask_t'(1) << outcome))
        dl.model.error($sformatf("%s %s judged %s, expected %s", what, list[i].describe(),
                                 dl_outcome_names(list[i].mask), outcome.name()));
    end
  endfunction

  // A probe while off has one outcome only when its frame's checks and commit
  // lie wholly inside the off span. After a short span the commit bound can
  // reach past the enable, so such a probe is left to the model's checks.
  function int drop_unsure(ref dl_message list[$]);
    dl_message kept[$];
    int dropped;
    foreach (list[i]) begin
      dl_frame frame = dl.model.frames_by_id(list[i].frame_id);
      int off = dl.model.off_index(port, frame);
      if (off >= 0 && dl.model.off_inside(port, off, frame)) kept.push_back(list[i]);
    end
    dropped = list.size() - kept.size();
    list = kept;
    return dropped;
  endfunction

  virtual task final_checks();
    int unplayed;
    int unsure;
    foreach (probe_frames[i]) begin
      dl_frame frame = probe_frames[i];
      if (frame.queued || frame.first_cycle > frame.due_cycle + 2)
        dl.model.error($sformatf("probe frame %0d started in cycle %0d, due %0d%s", frame.id,
                                 frame.first_cycle, frame.due_cycle,
                                 frame.queued ? ", behind another frame" : ""));
    end
    expect_outcome(must_play, DL_ACCEPTED, "window probe");
    expect_outcome(must_late, DL_LATE, "stale probe");
    unsure = drop_unsure(must_early) + drop_unsure(must_vanish);
    expect_outcome(must_early, DL_EARLY, "early probe while off");
    expect_outcome(must_vanish, DL_ACCEPTED, "probe while off");
    foreach (must_play[i]) begin
      if (!must_play[i].played) begin
        unplayed++;
        if (unplayed <= 8) dl.model.error($sformatf("window probe %s never played", must_play[i].describe()));
      end
    end
    foreach (must_vanish[i])
      if (must_vanish[i].played) dl.model.error($sformatf("%s played after the enable", must_vanish[i].describe()));
    hfh_log::info($sformatf("probes: %0d in the window (%0d unplayed), %0d stale, %0d early and %0d accepted while off, %0d while off left to the model",
                            must_play.size(), unplayed, must_late.size(), must_early.size(),
                            must_vanish.size(), unsure));
    super.final_checks();
  endtask
endclass
