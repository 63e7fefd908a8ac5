// FLUSH OF ANOTHER FLOW OF THE PORT
// A flow whose FLOW_BUSY has cleared gets messages while another flow of its
// port is still flushed, after a TX_OFFSET jump or after port enables just
// before the first lock. Its commits must be taken and played.
class dl_flush_other_flow_test extends dl_base_test;
  hfh_rng draw;
  bit prelock;
  int flow_list[$];
  int port_flows[NUM_PORTS][$];
  hfh_flow_cnt_e judged[4] = '{CNT_DL_ACCEPTED, CNT_DL_LATE, CNT_DL_EARLY, CNT_DL_DUPLICATE};
  longint count_before[NUM_FLOWS][4];

  // FLOW_BUSY release
  longint event_at;  // first write that set the bits
  longint busy_from;  // a read that begins earlier may find a bit not yet set
  longint busy_limit;  // a read that begins later must find the bit clear
  longint freed[NUM_FLOWS];  // cycle after the read that found the bit clear
  longint last_busy[NUM_FLOWS];  // first cycle of the last read that found it set
  int busy_reads[NUM_FLOWS];

  // Case per port
  longint ready_at[NUM_PORTS];  // messages are judged against the port's numbering from here
  longint base_bf[NUM_PORTS];  // case BFs lie 16 to 40 BFs past it, -1 for the BF under way
  int case_order[$];  // a port gets its case only after the ports ahead of it
  int case_flow[NUM_PORTS];
  int case_other[NUM_PORTS];
  dl_frame case_frames[NUM_PORTS][$];
  dl_message case_messages[$];
  bit counted[NUM_PORTS];  // the case flow's counters have been compared
  longint next_due;  // case frames of every port go out 40 cycles apart

  // Port enables before the first lock
  int rfn;
  longint pulse_cycle;
  longint enabled_at[NUM_PORTS];

  function new(hfh_env env, string name, bit prelock);
    super.new(env, name);
    this.prelock = prelock;
    draw = new(env.seed, 361);
    foreach (freed[f]) begin
      freed[f] = -1;
      last_busy[f] = -1;
    end
    foreach (ready_at[p]) begin
      ready_at[p] = 64'h7fff_ffff_ffff_ffff;
      base_bf[p] = -1;
      case_flow[p] = -1;
      case_other[p] = -1;
      enabled_at[p] = -1;
    end
  endfunction

  function longint now();
    return longint'(env.cycle);
  endfunction

  // SETUP
  function void add_flow(int flow, int port, int width, int samples, int n_log2);
    set_flow(flow, port, width, samples, n_log2);
    add_entry(port, flow);
    flow_list.push_back(flow);
    port_flows[port].push_back(flow);
  endfunction

  // Filler flows of N = 16 and four map entries, walked at the least cost each
  function void add_fillers(int first, int last, int ports);
    for (int f = first; f <= last; f++) add_flow(f, f % ports, 8, 1, 4);
  endfunction

  function void long_map(int flow, int base, int size);
    env.cfg.dl_flow[flow].map_base = MAP_W'(base);
    env.cfg.dl_flow[flow].map_size = MAP_W'(size);
    if (base + size > int'(next_map)) next_map = base + size;
  endfunction

  // Ports left disabled still get their option and ring before the table check
  virtual task configure();
    if (prelock) foreach (env.cfg.port[p]) env.regs.write_port(p);
    dl.configure();
  endtask

  task automatic read_judged(int flow, output longint counts[4]);
    foreach (judged[j]) begin
      bit [31:0] value;
      dl.read(HFH_FLOW_CNT(flow, int'(judged[j])), value);
      counts[j] = longint'(value);
    end
  endtask

  task automatic wait_all_free();
    foreach (flow_list[i])
      env.regs.poll(HFH_DL_FLOW(flow_list[i]), HFH_FLOW_BUSY_MASK, 0,
                    $sformatf("release of flow %0d", flow_list[i]));
  endtask

  // Every flow flushed by the writes, as if one discard took them all
  function longint flush_bound();
    longint total = 3;
    foreach (flow_list[i]) begin
      int size = dl.model.flows[flow_list[i]].map_size;
      total += (size + 2 > 9) ? size + 2 : 9;
    end
    return total + dl.model.sweep_frees_within(total + dl.model.busy_slack);
  endfunction

  virtual task body();
    if (prelock) prelock_body();
    else renumber_body();
  endtask

  // RENUMBERING
  // Port 0 at option 3 with flow 0 (N = 8), fillers 1 to 26 and flow 27 (N = 1)
  // over every map entry left. Traffic leaves messages stored ahead, then
  // TX_OFFSET moves the numbering 100 to 200 BFs either way.
  task automatic renumber_body();
    longint offset = 210 * BF_CYCLES + longint'(draw.range(0, 86));
    longint delta = longint'(draw.range(100, 200)) * BF_CYCLES + longint'(draw.range(0, 86));
    longint first_bf;
    set_eth();
    set_port(0, 3, offset);
    add_flow(0, 0, 8, 1, 3);
    add_fillers(1, 26, 1);
    add_flow(27, 0, 8, 1, 0);
    long_map(27, int'(next_map), int'(MAP_ENTRIES - next_map));
    case_order.push_back(0);
    start();
    wait_all_free();

    // Messages stored up to 20 BFs ahead of the play position at the jump
    traffic.use_enabled_flows();
    traffic.lead_min = 4 * BF_CYCLES;
    traffic.lead_max = 20 * BF_CYCLES;
    standard_traffic(60);
    run_bfs(50);
    dl.driver.hold = 1'b1;
    while (dl.driver.current != null) env.wait_cycles(1);
    dl.driver.flush();
    env.wait_cycles(400);
    foreach (flow_list[i]) read_judged(flow_list[i], count_before[flow_list[i]]);

    // Jump
    if (draw.chance(50)) offset += delta;
    else offset -= delta;
    event_at = now();
    dl.model.renumber(0, event_at);
    env.cfg.port[0].tx_offset = TX_OFFSET_W'(offset);
    dl.time_base.tx_offset[0] = offset;
    dl.model.ports[0].tx_offset = offset;
    env.regs.write(HFH_TX_OFFSET(0), 32'(offset));

    // The jump, and with it the discard, comes 33 cycles after the write,
    // or up to m - 2 cycles later when it waits for the beats of a BF
    busy_from = now() + 33 + dl.model.ports[0].mult();
    busy_limit = busy_from + flush_bound() + dl.model.busy_slack;
    first_bf = dl.time_base.port_bf_at(0, event_at + 33 + 16) + 1;
    base_bf[0] = first_bf;
    ready_at[0] = dl.time_base.port_start(0, first_bf) + 20;
    if (ready_at[0] < event_at + 60) ready_at[0] = event_at + 60;
    dl.driver.hold = 1'b0;
    hfh_log::info($sformatf("TX_OFFSET of port 0 moved by %0d BFs and %0d cycles to %0d in cycle %0d, new BF %0d/%0d/%0d starts in cycle %0d",
                            delta / BF_CYCLES, delta % BF_CYCLES, offset, event_at,
                            dl_abs_rfn(first_bf), dl_abs_z(first_bf), dl_abs_x(first_bf),
                            dl.time_base.port_start(0, first_bf)));

    watch_release();
    check_cases();
    after_traffic();
  endtask

  // ENABLES BEFORE THE FIRST LOCK
  // Four disabled ports at option 3 or 4 with 16 flows each, flow f on port
  // f mod 4, short flows 0 to 3 and fillers 4 to 63. The ports are enabled in
  // random order a few cycles apart, and the first pulse follows 30 to 90
  // cycles after the first one.
  task automatic prelock_body();
    int order[NUM_PORTS] = '{0, 1, 2, 3};
    for (int i = NUM_PORTS - 1; i > 0; i--) begin
      int j = int'(draw.range(0, i));
      int keep = order[i];
      order[i] = order[j];
      order[j] = keep;
    end
    foreach (order[i]) case_order.push_back(order[i]);

    set_eth();
    foreach (order[p]) begin
      set_port(p, int'(draw.range(3, 4)),
               longint'(draw.range(0, 40)) * BF_CYCLES + longint'(draw.range(0, 86)));
      env.cfg.port[p].enable = 1'b0;
    end
    foreach (order[p])
      add_flow(p, p, int'(draw.range(8, 16)), int'(draw.range(1, 2)), int'(draw.range(0, 3)));
    add_fillers(NUM_PORTS, NUM_FLOWS - 1, NUM_PORTS);

    // The walk goes in flow order over all ports, so flow 60 takes every map
    // entry left to hold the last flow of each port busy after the fillers
    long_map(NUM_FLOWS - NUM_PORTS, int'(next_map), int'(MAP_ENTRIES - next_map));
    rfn = int'(draw.range(1, 4095));
    configure();
    if (check_capture) dl.open_capture("dl.pcap", "dl_model.jsonl");
    foreach (flow_list[i]) read_judged(flow_list[i], count_before[flow_list[i]]);

    pulse_cycle = now() + 30 + longint'(draw.range(0, 60));
    dl.time_base.pulse_not_before = pulse_cycle;
    env.timing.start(pulse_cycle, RFN_W'(rfn));
    fork
      follow_lock();
    join_none
    foreach (order[i]) enable_port(order[i]);
    event_at = enabled_at[order[0]];
    busy_from = event_at;
    busy_limit = event_at + 1 + flush_bound() + dl.model.busy_slack;
    if (now() >= pulse_cycle)
      dl.model.error($sformatf("ports enabled until cycle %0d, the pulse came in %0d", now(),
                               pulse_cycle));
    hfh_log::info($sformatf("ports enabled in order %0d %0d %0d %0d from cycle %0d, first pulse in cycle %0d",
                            order[0], order[1], order[2], order[3], event_at, pulse_cycle));

    watch_release();
    check_cases();
    after_traffic();
  endtask

  task automatic enable_port(int port);
    env.regs.write(HFH_PORT_CTRL(port), (32'(1) << HFH_PORT_CTRL_ENABLE_SHIFT) |
                                        (32'(env.cfg.port[port].option) << HFH_PORT_CTRL_OPTION_SHIFT));
    enabled_at[port] = now();
    env.regs.port_on[port] = 1'b1;
    env.cfg.port[port].enable = 1'b1;
    dl.model.ports[port].enable = 1'b1;
    dl.model.port_switched(port, enabled_at[port]);
    dl.monitors[port].check_from = enabled_at[port];
  endtask

  // Messages count from the port's first BF start on. LOST counts from the
  // begin of the message that holds T + 2, which may or may not count.
  task automatic follow_lock();
    while (!dl.time_base.locked) env.wait_cycles(1);
    lock_cycle = dl.time_base.lock_cycle;
    if (lock_cycle != pulse_cycle)
      dl.model.error($sformatf("locked in cycle %0d, pulse planned for %0d", lock_cycle, pulse_cycle));
    foreach (ready_at[p]) begin
      longint low;
      longint high;
      longint first;
      dl.time_base.first_start_span(p, low, high, first);
      ready_at[p] = high + dl.model.begin_cycles + 4;
      foreach (port_flows[p][i]) begin
        int f = port_flows[p][i];
        int n = dl.model.flows[f].n();
        dl.model.start_lost(f, dl.model.begin_cycle(p, ((first + 2) / n) * n), high + 8);
      end
      hfh_log::info($sformatf("port %0d: option %0d, TX_OFFSET %0d, first BF starts %0d cycles after the pulse",
                              p, env.cfg.port[p].option, env.cfg.port[p].tx_offset,
                              low - lock_cycle));
    end
  endtask

  // RELEASE AND CASE MESSAGES
  // FLOW_BUSY is read until every bit has cleared. Once a flow reads clear
  // while another flow of its port still reads set, and the port's numbering
  // has begun, the free flow gets its three messages.
  task automatic watch_release();
    bit reported[NUM_FLOWS];
    bit watched[NUM_FLOWS];
    int fillers[$];
    int next_filler = 0;
    int left = flow_list.size();

    // First and last flow of each port every pass, one filler per pass
    foreach (port_flows[p]) begin
      if (port_flows[p].size() == 0) continue;
      watched[port_flows[p][0]] = 1'b1;
      watched[port_flows[p][port_flows[p].size() - 1]] = 1'b1;
    end
    foreach (flow_list[i]) if (!watched[flow_list[i]]) fillers.push_back(flow_list[i]);

    while (left > 0 && now() - event_at < 50_000) begin
      int pass[$];
      foreach (flow_list[i]) if (watched[flow_list[i]]) pass.push_back(flow_list[i]);
      for (int i = 0; i < fillers.size(); i++) begin
        int f = fillers[(next_filler + i) % fillers.size()];
        if (freed[f] >= 0) continue;
        pass.push_back(f);
        next_filler = (next_filler + i + 1) % fillers.size();
        break;
      end

      foreach (pass[i]) begin
        int f = pass[i];
        bit [31:0] value;
        longint began = now();
        if (freed[f] >= 0) continue;
        dl.read(HFH_DL_FLOW(f), value);
        if ((value & HFH_FLOW_BUSY_MASK) != 0) begin
          last_busy[f] = began;
          busy_reads[f]++;
          if (began > busy_limit && !reported[f]) begin
            dl.model.error($sformatf("FLOW_BUSY of flow %0d still set %0d cycles after the first write, bound %0d",
                                     f, began - event_at, busy_limit - event_at));
            reported[f] = 1'b1;
          end
        end else if (began >= busy_from) begin
          freed[f] = now() + 1;
          dl.model.flow_released(f, freed[f]);
          left--;
        end
        try_cases();
        foreach (case_flow[p]) if (counts_due(p)) compare_counts(p);
      end
    end
    foreach (flow_list[i]) begin
      int f = flow_list[i];
      if (freed[f] < 0) dl.model.error($sformatf("FLOW_BUSY of flow %0d never cleared", f));
      else
        hfh_log::info($sformatf("flow %0d on port %0d: FLOW_BUSY read set %0d times, clear from cycle %0d (%0d after the first write)",
                                f, dl.model.flows[f].port, busy_reads[f], freed[f],
                                freed[f] - event_at));
    end
  endtask

  // The busy flow is the last of the port to have read set, which is the
  // last to clear. A port whose flows have all cleared is passed over.
  function void try_cases();
    foreach (case_order[i]) begin
      int p = case_order[i];
      int free_flow = -1;
      int busy_flow = -1;
      bit all_free = 1'b1;
      if (case_flow[p] >= 0) continue;
      if (now() < ready_at[p]) return;
      foreach (port_flows[p][j]) begin
        int f = port_flows[p][j];
        if (freed[f] >= 0 && free_flow < 0) free_flow = f;
        if (freed[f] < 0) all_free = 1'b0;
        if (freed[f] < 0 && last_busy[f] >= 0) busy_flow = f;
      end
      if (all_free) continue;
      if (free_flow < 0 || busy_flow < 0) return;
      send_case(p, free_flow, busy_flow);
    end
  endfunction

  // Three frames of one message each, for distinct message slots 16 to 40
  // BFs ahead. Case frames are 40 cycles apart so that each finds the ingress
  // FIFO empty, because a frame queued behind another has no exact late bound.
  function void send_case(int port, int flow, int other);
    int n = dl.model.flows[flow].n();
    longint from = (base_bf[port] >= 0) ? base_bf[port] : dl.time_base.port_bf_at(port, now());
    longint choices[$];
    for (longint a = ((from + 16 + n - 1) / n) * n; a <= from + 40; a += n) choices.push_back(a);
    for (int i = choices.size() - 1; i > 0; i--) begin
      int j = int'(draw.range(0, i));
      longint keep = choices[i];
      choices[i] = choices[j];
      choices[j] = keep;
    end
    case_flow[port] = flow;
    case_other[port] = other;
    for (int i = 0; i < 3; i++) begin
      dl_message made[$];
      dl_frame frame;
      made.push_back(dl.model.new_message(flow, choices[i], traffic.next_seq[flow]));
      traffic.next_seq[flow] = (traffic.next_seq[flow] + 1) & 'hffff;
      traffic.reserved[dl.model.group_key(flow, choices[i])] = 1'b1;
      if (next_due < now() + 1) next_due = now() + 1;
      frame = frame_of(made, next_due);
      next_due += 40;
      dl.driver.push(frame);
      case_frames[port].push_back(frame);
      case_messages.push_back(made[0]);
    end
    hfh_log::info($sformatf("port %0d: flow %0d clear since cycle %0d, flow %0d set in cycle %0d, messages for BFs %0d, %0d and %0d past %0d/%0d/%0d from cycle %0d",
                            port, flow, freed[flow], other, last_busy[other], choices[0] - from,
                            choices[1] - from, choices[2] - from, dl_abs_rfn(from),
                            dl_abs_z(from), dl_abs_x(from), case_frames[port][0].due_cycle));
  endfunction

  // CHECKS
  function longint case_tlast(int port);
    longint tlast = -1;
    foreach (case_frames[port][i]) begin
      if (case_frames[port][i].last_cycle < 0) return -1;
      if (case_frames[port][i].last_cycle > tlast) tlast = case_frames[port][i].last_cycle;
    end
    return tlast;
  endfunction

  // Three BFs after the commit bound and the counter lag
  function bit counts_due(int port);
    longint tlast = case_tlast(port);
    if (case_flow[port] < 0 || counted[port] || tlast < 0) return 1'b0;
    return now() >= tlast + dl.model.commit_cycles + dl.model.counter_cycles + 3 * BF_CYCLES;
  endfunction

  task automatic compare_counts(int port);
    int f = case_flow[port];
    longint after[4];
    counted[port] = 1'b1;
    read_judged(f, after);
    foreach (judged[j]) begin
      longint wanted = (j == 0) ? longint'(case_frames[port].size()) : 0;
      if (after[j] - count_before[f][j] != wanted)
        dl.model.error($sformatf("flow %0d: %s moved by %0d, expected %0d, in the %0d cycles after the last of its %0d frames",
                                 f, judged[j].name(), after[j] - count_before[f][j], wanted,
                                 now() - case_tlast(port), case_frames[port].size()));
    end
  endtask

  // A case counts as reached when the other flow still read set after the
  // last beat of its port's third frame
  task automatic check_cases();
    int reached = 0;
    foreach (case_order[k]) begin
      int p = case_order[k];
      longint tlast = -1;
      if (case_flow[p] < 0) begin
        dl.model.error($sformatf("port %0d: no flow read clear while another still read set", p));
        continue;
      end
      foreach (case_frames[p][i]) begin
        while (case_frames[p][i].last_cycle < 0 && now() - event_at < 50_000) env.wait_cycles(1);
        if (case_frames[p][i].last_cycle > tlast) tlast = case_frames[p][i].last_cycle;
      end
      if (last_busy[case_other[p]] > tlast) begin
        reached++;
        hfh_log::info($sformatf("port %0d: flow %0d still read FLOW_BUSY %0d cycles after the last frame of flow %0d ended in cycle %0d",
                                p, case_other[p], last_busy[case_other[p]] - tlast, case_flow[p],
                                tlast));
      end else begin
        dl.model.error($sformatf("port %0d: flow %0d read clear before the last frame of flow %0d ended in cycle %0d",
                                 p, case_other[p], case_flow[p], tlast));
      end
    end
    if (reached == 0)
      dl.model.error("no flow got messages while another flow of its port was still flushed");

    foreach (case_flow[p]) begin
      while (case_flow[p] >= 0 && !counts_due(p) && !counted[p]) env.wait_cycles(1);
      if (counts_due(p)) compare_counts(p);
    end
  endtask

  // Traffic on every flow once all are free again
  task automatic after_traffic();
    traffic.lead_min = 6 * BF_CYCLES;
    traffic.lead_max = 40 * BF_CYCLES;
    traffic.use_enabled_flows();
    standard_traffic(60);
    bfs = 60;
    finish_traffic();
  endtask

  virtual task final_checks();
    foreach (case_messages[i]) begin
      dl_message message = case_messages[i];
      if (message.mask != (dl_mask_t'(1) << DL_ACCEPTED) || !message.played)
        dl.model.error($sformatf("%s sent after its FLOW_BUSY cleared judged %s%s", message.describe(),
                                 dl_outcome_names(message.mask), message.played ? "" : ", not played"));
    end
    foreach (case_frames[p])
      foreach (case_frames[p][i])
        if (case_frames[p][i].queued)
          dl.model.error($sformatf("frame %0d of flow %0d went behind another frame", case_frames[p][i].id,
                                   case_flow[p]));
    if (case_messages.size() == 0) dl.model.error("no case message was sent");
    super.final_checks();
  endtask
endclass
