// SWEPT POSITION UNDER LOAD
// Downlink traffic at the flows' nominal rates through a 50 Gb/s line, with
// every message sent a fixed span of BFs ahead of its port, a port switched
// off and on under that load, and probe messages on both sides of the early
// band. The playout and the counters are checked by the downlink model.
typedef enum {
  DL_SWEPT_FULL,  // four option-9 ports of 16 flows (w = 15, k = 6, N = 8)
  DL_SWEPT_POOL   // two option-10 ports of 16 flows (w = 16, k = 2, N = 1, 64-byte slots)
} dl_swept_load_e;

typedef enum {
  DL_SWEPT_NOTHING,
  DL_SWEPT_OFF,  // the switched port is disabled just before the probe frame
  DL_SWEPT_ON
} dl_swept_action_e;

class dl_swept_batch;
  dl_message messages[$];
endclass

class dl_swept_load;
  dl_base_test test;
  hfh_env env;
  dl_env dl;
  hfh_rng draw;
  dl_swept_load_e kind;

  // Traffic
  int lead_min;  // port's last BF start to a message's first BF, in BFs
  int lead_max;
  int frame_least;  // messages per frame
  int frame_most;
  bit shared_lead;  // every flow of a port sends a group at the same lead
  bit pool_maybe;  // background messages may find the pool empty
  int flow_list[$];
  int port_flows[NUM_PORTS][$];
  bit live[NUM_PORTS];  // the port's flows get messages
  bit sending;
  longint next_bf[NUM_FLOWS];
  int seq[NUM_FLOWS];
  longint sent_to[NUM_PORTS];  // last due BF of the port sent
  longint lead_bf[NUM_PORTS];  // group and lead drawn last, for a shared lead
  int lead_value[NUM_PORTS];
  dl_swept_batch plan[longint];  // by port and due BF
  dl_message carry[$];  // a short remainder waits one BF for more messages
  bit reserved[longint];  // groups that probes took
  int frames_made;
  int messages_made;

  // Switched port
  int switched_port = 3;
  int switches;
  bit sampling;

  // Probes
  dl_message accepted_side[$];  // must be accepted and played
  dl_message early_side[$];  // must count EARLY
  dl_frame probe_frames[$];
  longint probe_first[$];
  longint probe_last[$];
  int rounds;
  int probes_per_side = 2;
  int hold_cycles = 200;  // line held before a probe frame, for the FIFO to drain
  bit probe_ids[int];

  function new(dl_base_test test, dl_swept_load_e kind);
    this.test = test;
    this.env = test.env;
    this.dl = test.dl;
    this.kind = kind;
    draw = new(env.seed, 351);
  endfunction

  function longint now();
    return longint'(env.cycle);
  endfunction

  // CONFIGURATION
  function void configure();
    test.set_eth();
    if (kind == DL_SWEPT_FULL) begin
      for (int p = 0; p < NUM_PORTS; p++) test.set_port(p, 9, longint'(draw.range(0, RF_CYCLES - 1)));
      for (int f = 0; f < NUM_FLOWS; f++) add_flow(f, f / 16, 15, 6, 3, 0);
      lead_min = 122;
      lead_max = 129;
      frame_least = 7;
      frame_most = 7;
      shared_lead = 1'b1;

      // With one probe a side the frame's last beat comes early enough that
      // the latest commit falls two BFs after the first beat, not three
      probes_per_side = 1;
    end else begin
      int flexible[$];
      for (int p = 0; p < 2; p++) test.set_port(p, 10, longint'(draw.range(0, RF_CYCLES - 1)));
      for (int f = 0; f < 32; f++) begin
        test.set_flow(f, f / 16, 16, 2, 0, 64);
        flow_list.push_back(f);
        port_flows[f / 16].push_back(f);
        if (f < 16) test.add_entry(0, f);
        else flexible.push_back(f);
      end
      test.place_flexible(1, flexible);
      lead_min = 100;
      lead_max = 140;
      frame_least = 1;
      frame_most = 16;
      pool_maybe = 1'b1;
      switched_port = -1;
    end
    foreach (flow_list[i]) begin
      hfh_dl_flow_cfg_t flow = env.cfg.dl_flow[flow_list[i]];
      if (i == 0 || flow_list[i] == 16 || flow_list[i] == 48)
        hfh_log::info($sformatf("flow %0d on port %0d: w %0d k %0d N %0d, %0d-byte slots, map %0d + %0d",
                                flow_list[i], flow.port, flow.width, flow.samples, 1 << flow.n_log2,
                                flow.slot_bytes, flow.map_base, flow.map_size));
    end
    foreach (env.cfg.port[p])
      if (env.cfg.port[p].enable)
        hfh_log::info($sformatf("port %0d option %0d, TX_OFFSET %0d", p, env.cfg.port[p].option,
                                env.cfg.port[p].tx_offset));
  endfunction

  function void add_flow(int flow, int port, int width, int samples, int n_log2, int slot_bytes);
    test.set_flow(flow, port, width, samples, n_log2, slot_bytes);
    test.add_entry(port, flow);
    flow_list.push_back(flow);
    port_flows[port].push_back(flow);
  endfunction

  // TRAFFIC
  // Once per local BF, every live flow plans its messages up to lead_max BFs
  // ahead of its port, each due when its port's BF start leaves it lead BFs
  // ahead. The messages due go out in random order, frame_least to
  // frame_most to a frame. With frames of fixed size a remainder waits one
  // BF while its messages stay at least lead_min ahead, because the full
  // load fills the line only in full frames.
  task automatic start_traffic();
    // A port enabled after its flows discards them, and their commits are
    // dropped until FLOW_BUSY clears
    foreach (flow_list[i])
      env.regs.poll(HFH_DL_FLOW(flow_list[i]), HFH_FLOW_BUSY_MASK, 0,
                    $sformatf("release of flow %0d", flow_list[i]));
    foreach (live[p]) begin
      live[p] = env.cfg.port[p].enable;
      if (live[p]) restart(p);
    end
    sending = 1'b1;
    fork
      send_loop();
    join_none
  endtask

  task automatic stop_traffic();
    sending = 1'b0;
    env.wait_cycles(2 * BF_CYCLES);
  endtask

  function void restart(int port);
    longint bf = dl.time_base.port_bf_at(port, now());
    foreach (port_flows[port][i]) begin
      int f = port_flows[port][i];
      int n = dl.model.flows[f].n();
      longint first = bf + lead_min + 1;
      next_bf[f] = ((first + n - 1) / n) * n;
    end
    sent_to[port] = bf;
    lead_bf[port] = -1;
    live[port] = 1'b1;
  endfunction

  task automatic send_loop();
    longint tick = dl.time_base.local_bf(now());
    while (sending) begin
      while (sending && dl.time_base.local_bf(now()) == tick) env.wait_cycles(1);
      if (!sending) break;
      tick = dl.time_base.local_bf(now());
      plan_messages();
      send_due();
    end
  endtask

  function longint plan_key(int port, longint due_bf);
    return (longint'(port) << 48) | due_bf;
  endfunction

  function int lead_of(int port, longint abs_bf);
    if (!shared_lead) return int'(draw.range(lead_min, lead_max));
    if (lead_bf[port] != abs_bf) begin
      lead_bf[port] = abs_bf;
      lead_value[port] = int'(draw.range(lead_min + 1, lead_max));
    end
    return lead_value[port];
  endfunction

  function void plan_messages();
    foreach (flow_list[i]) begin
      int f = flow_list[i];
      int port = dl.model.flows[f].port;
      int n = dl.model.flows[f].n();
      longint bf;
      if (!live[port]) continue;
      bf = dl.time_base.port_bf_at(port, now());
      while (next_bf[f] <= bf + lead_max) begin
        longint a = next_bf[f];
        longint due;
        longint key;
        dl_message message;
        next_bf[f] += n;
        if (reserved.exists(dl.model.group_key(f, a))) continue;
        due = a - lead_of(port, a);
        if (due < bf) due = bf;
        message = dl.model.new_message(f, a, seq[f]);
        seq[f] = (seq[f] + 1) & 'hffff;
        message.pool_maybe = pool_maybe;
        key = plan_key(port, due);
        if (!plan.exists(key)) plan[key] = new();
        plan[key].messages.push_back(message);
      end
    end
  endfunction

  function bit can_wait(dl_message message);
    return message.abs_bf - dl.time_base.port_bf_at(message.port, now()) - 1 >= lead_min;
  endfunction

  task automatic send_due();
    dl_message due[$] = carry;
    carry.delete();
    foreach (live[p]) begin
      longint bf = dl.time_base.port_bf_at(p, now());
      if (!live[p]) continue;
      for (longint d = sent_to[p] + 1; d <= bf; d++) begin
        longint key = plan_key(p, d);
        if (!plan.exists(key)) continue;
        foreach (plan[key].messages[i]) due.push_back(plan[key].messages[i]);
        plan.delete(key);
      end
      if (bf > sent_to[p]) sent_to[p] = bf;
    end
    for (int i = due.size() - 1; i > 0; i--) begin
      int j = int'(draw.range(0, i));
      dl_message keep = due[i];
      due[i] = due[j];
      due[j] = keep;
    end

    while (due.size() != 0) begin
      int size = int'(draw.range(frame_least, frame_most));
      dl_frame frame;
      if (due.size() < size && frame_least == frame_most) begin
        bit wait_ok = 1'b1;
        foreach (due[i]) if (!can_wait(due[i])) wait_ok = 1'b0;
        if (wait_ok) begin
          carry = due;
          break;
        end
      end
      frame = dl.model.new_frame();
      while (due.size() != 0 && frame.messages.size() < size) frame.add(due.pop_front());
      frame.due_cycle = now();
      dl.driver.push(frame);
      frames_made++;
      messages_made += frame.messages.size();
    end
  endtask

  // Messages of the port not yet sent are dropped
  function void forget_port(int port);
    longint keys[$];
    dl_message kept[$];
    foreach (plan[key]) if (int'(key >> 48) == port) keys.push_back(key);
    foreach (keys[i]) plan.delete(keys[i]);
    foreach (carry[i]) if (carry[i].port != port) kept.push_back(carry[i]);
    carry = kept;
  endfunction

  // Pages in use, sampled twice per BF
  task automatic sample_pages();
    while (sampling) begin
      dl.sample_pages();
      env.wait_cycles(BF_CYCLES / 2);
    end
  endtask

  task automatic start_sampling();
    sampling = 1'b1;
    fork
      sample_pages();
    join_none
  endtask

  // PORT DISABLE AND ENABLE
  // The uplink side of the port, when it runs, stops and starts around these
  virtual task before_off(int port);
  endtask

  virtual task after_on(int port);
  endtask

  task automatic write_port_ctrl(int port, bit enable);
    env.regs.write(HFH_PORT_CTRL(port), (32'(enable) << HFH_PORT_CTRL_ENABLE_SHIFT) |
                                        (32'(env.cfg.port[port].option) << HFH_PORT_CTRL_OPTION_SHIFT));
    env.regs.port_on[port] = enable;
    env.cfg.port[port].enable = enable;
    if (enable) begin
      env.cfg.port_enabled_at[port] = hfh_log::cycle;
      env.ul_model.port_enabled(port, hfh_log::cycle);
    end
  endtask

  // The port's flows stay enabled and LOST of the BFs begun last is uncertain
  task automatic switch_off(int port, output longint at);
    live[port] = 1'b0;
    forget_port(port);
    write_port_ctrl(port, 1'b0);
    at = now();
    dl.model.ports[port].enable = 1'b0;
    dl.model.port_switched(port, at);
    foreach (port_flows[port][i]) begin
      int f = port_flows[port][i];
      if (dl.model.lost_counting[f])
        dl.model.pause_lost(f, at - 2 * BF_CYCLES, at - 2 * BF_CYCLES, 64'h7fff_ffff_ffff_ffff);
    end
  endtask

  // The first two BFs after the enable carry zero IQ, and LOST is sure from
  // the third
  task automatic switch_on(int port, output longint at);
    longint first;
    dl.model.ports[port].enable = 1'b1;
    write_port_ctrl(port, 1'b1);
    at = now();
    dl.model.port_switched(port, at);
    first = dl.time_base.port_bf_at(port, at) + 1;
    dl.model.zero_ok_from[port] = at;
    dl.model.zero_ok_until[port] = dl.time_base.port_start(port, first + 1) + 2;
    dl.monitors[port].previous_bf = -1;
    dl.monitors[port].active = 1'b0;
    foreach (port_flows[port][i]) dl.model.lost_from_definite[port_flows[port][i]] = at + 3 * BF_CYCLES;
  endtask

  // FLOW_BUSY of every flow of the port until it reads clear. A read that
  // begins past the bound and still finds it set is an error.
  task automatic flows_free(int port, longint event_at, output longint free_at);
    longint limit = event_at + 1 + dl.model.busy_bound(port) + dl.model.busy_slack;
    foreach (port_flows[port][i]) begin
      bit [31:0] value;
      bit reported;
      do begin
        longint began = now();
        dl.read(HFH_DL_FLOW(port_flows[port][i]), value);
        if ((value & HFH_FLOW_BUSY_MASK) != 0 && began > limit && !reported) begin
          dl.model.error($sformatf("FLOW_BUSY of flow %0d still set %0d cycles after the write, bound %0d",
                                   port_flows[port][i], began - event_at, limit - event_at));
          reported = 1'b1;
        end
      end while ((value & HFH_FLOW_BUSY_MASK) != 0 && now() - event_at < 50_000);
    end
    free_at = now() + 1;
    if (dl.model.switch_busy[port].size() != 0 && dl.model.switch_busy[port][$] > free_at)
      dl.model.switch_busy[port][$] = free_at;
  endtask

  function string place(int port, longint cycle);
    longint bf = dl.time_base.port_bf_at(port, cycle);
    return $sformatf("%0d cycles into BF %0d/%0d/%0d", cycle - dl.time_base.port_start(port, bf),
                     dl_abs_rfn(bf), dl_abs_z(bf), dl_abs_x(bf));
  endfunction

  // Off for off_bfs BFs. With a probe port the writes fall just before a
  // probe frame of that port, so the frame is judged while the switched
  // port's flows are flushed.
  task automatic switch_round(int off_bfs, int probe_port = -1);
    int port = switched_port;
    longint off_at;
    longint on_at;
    longint free_at;
    longint on_target;
    before_off(port);
    if (probe_port >= 0) begin
      probe_round(probe_port, DL_SWEPT_OFF, off_at);
    end else begin
      longint bf = dl.time_base.port_bf_at(port, now()) + 1;
      env.wait_until(dl.time_base.port_start(port, bf) + longint'(draw.range(20, 60)));
      switch_off(port, off_at);
    end
    flows_free(port, off_at, free_at);
    hfh_log::info($sformatf("switch %0d: port %0d off in cycle %0d, %s, flows free %0d cycles later",
                            switches, port, off_at, place(port, off_at), free_at - off_at));

    on_target = off_at + longint'(off_bfs) * BF_CYCLES + longint'(draw.range(0, 86));
    if (probe_port >= 0) begin
      env.wait_until(on_target - hold_cycles - BF_CYCLES);
      probe_round(probe_port, DL_SWEPT_ON, on_at);
    end else begin
      env.wait_until(on_target);
      switch_on(port, on_at);
    end
    flows_free(port, on_at, free_at);
    hfh_log::info($sformatf("switch %0d: port %0d on in cycle %0d, %s, %0d BFs off, flows free %0d cycles later",
                            switches, port, on_at, place(port, on_at),
                            dl.time_base.port_bf_at(port, on_at) - dl.time_base.port_bf_at(port, off_at),
                            free_at - on_at));
    after_on(port);
    restart(port);
    switches++;
  endtask

  // PROBES
  // Early limit from a swept BF: the start of the page slot holding it plus
  // the ring. A message is inside the band's accepted side when its last
  // byte lies more than one BF (M / N ring bytes) below the limit from P - 3,
  // and past the early side when it lies at least one BF beyond the limit
  // from P. Both compare in N-ths of a byte.
  function longint last_byte(int flow, longint abs_bf);
    dl_flow_setup setup = dl.model.flows[flow];
    return dl.model.ring_position(setup, abs_bf) + setup.data_bytes() - 1;
  endfunction

  function bit below_band(int flow, longint abs_bf, longint swept);
    dl_flow_setup setup = dl.model.flows[flow];
    return last_byte(flow, abs_bf) * setup.n() <
        dl.model.early_limit(setup, swept) * setup.n() - setup.slot_bytes;
  endfunction

  function bit past_band(int flow, longint abs_bf, longint swept);
    dl_flow_setup setup = dl.model.flows[flow];
    return last_byte(flow, abs_bf) * setup.n() >=
        dl.model.early_limit(setup, swept) * setup.n() + setup.slot_bytes;
  endfunction

  // The play position is at least T + 3 once the playout has begun BF T + 2,
  // begin_cycles into BF T, and at most T + 3 at the latest commit
  function longint play_low(int port, longint cycle);
    longint bf = dl.time_base.port_bf_at(port, cycle);
    return (cycle >= dl.time_base.port_start(port, bf) + dl.model.begin_cycles) ? bf + 3 : bf + 2;
  endfunction

  function longint play_high(int port, longint tlast);
    return dl.time_base.port_bf_at(port, tlast + dl.model.commit_cycles) + 3;
  endfunction

  // Last group inside the accepted side and first past the early side
  function void edges(int flow, longint low, longint high, output longint a_in,
                      output longint a_out);
    int n = dl.model.flows[flow].n();
    longint a = ((low + n - 1) / n) * n;
    a_in = -1;
    a_out = -1;
    for (int i = 0; i < 600 && a_out < 0; i++, a += n) begin
      if (below_band(flow, a, low - 3)) a_in = a;
      if (past_band(flow, a, high)) a_out = a;
    end
  endfunction

  function dl_message probe_message(int flow, longint abs_bf);
    dl_message message = dl.model.new_message(flow, abs_bf, seq[flow]);
    seq[flow] = (seq[flow] + 1) & 'hffff;
    reserved[dl.model.group_key(flow, abs_bf)] = 1'b1;
    probe_ids[message.id] = 1'b1;
    return message;
  endfunction

  // Nothing on the line and the ingress FIFO empty, as far as the driver
  // can tell
  function bit line_idle();
    return dl.driver.current == null && !dl.driver.tvalid &&
        now() + 1 >= dl.driver.previous_tlast + 2 * dl.driver.previous_beats + 33;
  endfunction

  // The pool holds at least a page for every probe on the accepted side.
  // While the line is held nothing takes a page, so the count only grows.
  task automatic wait_pages(int wanted, longint until_cycle, output bit ready);
    bit [31:0] value;
    ready = 1'b0;
    while (now() < until_cycle) begin
      dl.read(HFH_FREE_PAGES, value);
      if (int'(value & HFH_FREE_PAGES_COUNT_MASK) >= wanted) begin
        ready = 1'b1;
        return;
      end
    end
  endtask

  // One probe frame of the port's flows, probes_per_side on each side of the
  // band, first beat begin_cycles + 4 into a BF of the port. The line is
  // held until the ingress FIFO is empty and the pool has pages, and then
  // the frame goes first. An action on the switched port comes 40 cycles
  // before the frame.
  task automatic probe_round(int port, dl_swept_action_e action, output longint action_at);
    int chosen[$] = port_flows[port];
    dl_message made[$];
    dl_frame frame;
    longint first;
    longint last;
    longint low;
    longint high;
    int bytes = 14;
    int attempt = 0;
    bit ready = 1'b0;
    action_at = -1;

    // Flows for the two sides
    for (int i = chosen.size() - 1; i > 0; i--) begin
      int j = int'(draw.range(0, i));
      int keep = chosen[i];
      chosen[i] = chosen[j];
      chosen[j] = keep;
    end
    while (chosen.size() > 2 * probes_per_side) void'(chosen.pop_back());
    bytes += chosen.size() * (((12 + dl.model.flows[chosen[0]].data_bytes()) + 3) / 4) * 4;

    // Hold the line ahead of a BF of the port. An inside probe can straddle
    // two page slots.
    while (!ready) begin
      longint bf = dl.time_base.port_bf_at(port, now() + hold_cycles + 1) + 1;
      longint due;
      first = dl.time_base.port_start(port, bf) + dl.model.begin_cycles + 4;
      due = first - ((action == DL_SWEPT_NOTHING) ? 10 : 50);
      env.wait_until(first - hold_cycles);
      dl.driver.hold = 1'b1;
      while (!line_idle() && now() < due) env.wait_cycles(1);
      if (line_idle()) wait_pages(2 * probes_per_side, due, ready);
      attempt++;
      if (attempt == 40) begin
        dl.model.error($sformatf("no room for a probe frame of port %0d from cycle %0d", port,
                                 first - 40 * BF_CYCLES));
        dl.driver.hold = 1'b0;
        return;
      end
    end

    // Disable or enable the switched port while the line is quiet
    if (action != DL_SWEPT_NOTHING) begin
      env.wait_until(first - 40);
      if (action == DL_SWEPT_OFF) switch_off(switched_port, action_at);
      else switch_on(switched_port, action_at);
    end

    // Probes for the frame's check and commit span, so the band is the one
    // between P - 3 at the first beat and P at the latest commit
    env.wait_until(first - 1);
    last = first + (longint'(bytes) * 1000 + 18_707) / 18_708 + 4;
    low = play_low(port, first);
    high = play_high(port, last + 2);
    foreach (chosen[i]) begin
      int f = chosen[i];
      longint a_in;
      longint a_out;
      edges(f, low, high, a_in, a_out);
      if (a_in < 0 || a_out < 0) begin
        dl.model.error($sformatf("flow %0d has no edge from P %0d to %0d", f, low, high));
        continue;
      end
      if (i < probes_per_side) begin
        made.push_back(probe_message(f, a_in));
        accepted_side.push_back(made[$]);
      end else begin
        made.push_back(probe_message(f, a_out));
        early_side.push_back(made[$]);
      end
      if (i == 0 || i == probes_per_side)
        hfh_log::info($sformatf("probe %0d port %0d flow %0d %s at P+%0d: last byte %0d, limits %0d from P-3 and %0d from P",
                                rounds, port, f, (i < probes_per_side) ? "inside" : "early",
                                made[$].abs_bf - low, last_byte(f, made[$].abs_bf),
                                dl.model.early_limit(dl.model.flows[f], low - 3),
                                dl.model.early_limit(dl.model.flows[f], high)));
    end
    frame = test.frame_of(made, now());
    frame.build();
    dl.driver.pending.push_front(frame);
    dl.driver.hold = 1'b0;
    probe_frames.push_back(frame);
    probe_first.push_back(first);
    probe_last.push_back(last);
    hfh_log::info($sformatf("probe %0d: port %0d frame %0d in cycle %0d, %s, P from %0d to %0d",
                            rounds, port, frame.id, first, place(port, first),
                            low - dl.time_base.port_bf_at(port, first),
                            high - dl.time_base.port_bf_at(port, first)));
    rounds++;
  endtask

  task automatic probe(int port);
    longint unused;
    probe_round(port, DL_SWEPT_NOTHING, unused);
  endtask

  // END OF RUN
  task automatic drain();
    dl.wait_idle(longint'(lead_max + 400) * BF_CYCLES);
    dl.drain();
    sampling = 1'b0;
  endtask

  // Lead of the background messages at their frame's last beat
  function void report(string name);
    longint least = -1;
    longint most = -1;
    foreach (dl.model.messages[i]) begin
      dl_message message = dl.model.messages[i];
      dl_frame frame = dl.model.frames_by_id(message.frame_id);
      longint lead;
      if (probe_ids.exists(message.id) || frame == null || frame.last_cycle < 0) continue;
      lead = message.abs_bf - dl.time_base.port_bf_at(message.port, frame.last_cycle);
      if (least < 0 || lead < least) least = lead;
      if (lead > most) most = lead;
    end
    hfh_log::metric($sformatf("%s_peak_pages", name), $sformatf("%0d", dl.peak_pages));
    hfh_log::info($sformatf("%0d messages in %0d frames, %0d to %0d BFs ahead at tlast, peak %0d of %0d pool pages, %0d switches, %0d probe frames",
                            messages_made, frames_made, least, most, dl.peak_pages, dl.pool_pages,
                            switches, rounds));
  endfunction

  // Every message of the ports that stay on is accepted and plays
  function void check_played(int skip_port);
    int bad;
    int total;
    foreach (dl.model.messages[i]) begin
      dl_message message = dl.model.messages[i];
      if (message.port == skip_port) continue;
      total++;
      if (message.mask == (dl_mask_t'(1) << DL_ACCEPTED) && message.played) continue;
      bad++;
      if (bad <= 8)
        dl.model.error($sformatf("%s %s%s", message.describe(), dl_outcome_names(message.mask),
                                 message.played ? "" : ", not played"));
    end
    if (bad > 0) dl.model.error($sformatf("%0d of %0d messages not accepted and played", bad, total));
  endfunction

  // Probe frames left when planned, and every probe has its outcome
  function void check_probes();
    int played = 0;
    foreach (probe_frames[i]) begin
      dl_frame frame = probe_frames[i];
      if (frame.first_cycle < probe_first[i] || frame.first_cycle > probe_first[i] + 2 ||
          frame.last_cycle > probe_last[i] || frame.queued)
        dl.model.error($sformatf("probe frame %0d in cycles %0d to %0d%s, planned %0d to %0d",
                                 frame.id, frame.first_cycle, frame.last_cycle,
                                 frame.queued ? " behind another frame" : "", probe_first[i],
                                 probe_last[i]));
    end
    foreach (accepted_side[i]) begin
      if (accepted_side[i].mask != (dl_mask_t'(1) << DL_ACCEPTED) || !accepted_side[i].played)
        dl.model.error($sformatf("probe %s inside the band judged %s%s", accepted_side[i].describe(),
                                 dl_outcome_names(accepted_side[i].mask),
                                 accepted_side[i].played ? "" : ", not played"));
      else played++;
    end
    foreach (early_side[i])
      if (early_side[i].mask != (dl_mask_t'(1) << DL_EARLY))
        dl.model.error($sformatf("probe %s past the band judged %s", early_side[i].describe(),
                                 dl_outcome_names(early_side[i].mask)));
    if (accepted_side.size() == 0 || early_side.size() == 0) dl.model.error("no probe was sent");
    hfh_log::info($sformatf("probes: %0d inside the band, %0d played, %0d past it", accepted_side.size(),
                            played, early_side.size()));
  endfunction

  // Messages that found no page count POOL_EXHAUSTED and play zeros, every
  // other one is accepted and plays
  task automatic check_pool();
    bit [31:0] value;
    int accepted = 0;
    int exhausted = 0;
    int other = 0;
    foreach (dl.model.messages[i]) begin
      dl_message message = dl.model.messages[i];
      if (probe_ids.exists(message.id)) continue;
      if (message.mask == (dl_mask_t'(1) << DL_ACCEPTED) && message.played) accepted++;
      else if (message.mask == (dl_mask_t'(1) << DL_POOL) && !message.played) exhausted++;
      else begin
        other++;
        if (other <= 8)
          dl.model.error($sformatf("%s %s%s", message.describe(), dl_outcome_names(message.mask),
                                   message.played ? ", played" : ""));
      end
    end
    dl.read(HFH_GLOBAL_CNT(int'(GCNT_POOL_EXHAUSTED)), value);
    if (int'(value) != exhausted)
      dl.model.error($sformatf("POOL_EXHAUSTED counts %0d, %0d messages played zeros", value,
                               exhausted));
    if (exhausted == 0) dl.model.error("no message found the pool empty");
    dl.read(HFH_ERR_STATUS, value);
    if ((value & (32'(1) << GCNT_POOL_EXHAUSTED)) == 0)
      dl.model.error("ERR_STATUS.POOL_EXHAUSTED not set");
    hfh_log::metric("dl_swept_pool_exhausted", $sformatf("%0d", exhausted));
    hfh_log::info($sformatf("%0d messages accepted and played, %0d found no page, %0d otherwise",
                            accepted, exhausted, other));
  endtask
endclass

// Ports 0 to 2 carry the full load throughout, port 3 is switched off and on
// three times: for a few BFs, for more than a ring lap and for tens of BFs
class dl_swept_port_toggle_test extends dl_base_test;
  dl_swept_load load;

  function new(hfh_env env, string name);
    super.new(env, name);
    load = new(this, DL_SWEPT_FULL);
    env.cycle_limit = 400_000;
  endfunction

  virtual task body();
    int off_bfs[3];
    load.configure();
    dl.driver.line_rate = 1'b1;
    start();
    load.start_traffic();
    load.start_sampling();
    off_bfs = '{int'(load.draw.range(3, 8)), int'(load.draw.range(257, 300)),
                int'(load.draw.range(20, 60))};
    run_bfs(150);
    foreach (off_bfs[i]) begin
      load.switch_round(off_bfs[i]);
      run_bfs(230);
    end
    load.stop_traffic();
    load.drain();
    load.report(name);
  endtask

  virtual task final_checks();
    load.check_played(load.switched_port);
    super.final_checks();
  endtask
endclass

// Two option-10 ports whose rings need more pages than the pool holds
class dl_swept_pool_exhausted_test extends dl_base_test;
  dl_swept_load load;

  function new(hfh_env env, string name);
    super.new(env, name);
    load = new(this, DL_SWEPT_POOL);
    env.cycle_limit = 300_000;
  endfunction

  virtual task body();
    load.configure();
    dl.driver.line_rate = 1'b1;
    start();
    load.start_traffic();
    load.start_sampling();
    run_bfs(700);
    load.stop_traffic();
    load.drain();
    load.report(name);
  endtask

  virtual task final_checks();
    load.check_pool();
    super.final_checks();
  endtask
endclass

// Probes on both sides of the early band under either load. Under the full
// load the switches of port 3 fall just before probe frames of the other
// ports, and port 3 is probed as soon as its flows are free again.
class dl_swept_early_edge_test extends dl_base_test;
  dl_swept_load load;

  function new(hfh_env env, string name, dl_swept_load_e kind);
    super.new(env, name);
    load = new(this, kind);
    env.cycle_limit = 400_000;
  endfunction

  virtual task body();
    load.configure();
    dl.driver.line_rate = 1'b1;
    start();
    load.start_traffic();
    load.start_sampling();
    run_bfs(150);
    if (load.kind == DL_SWEPT_FULL) begin
      int off_bfs[3] = '{int'(load.draw.range(3, 8)), int'(load.draw.range(257, 300)),
                         int'(load.draw.range(20, 60))};
      foreach (off_bfs[i]) begin
        load.probe(i % 3);
        run_bfs(110);
        load.switch_round(off_bfs[i], (i + 1) % 3);
        load.probe(load.switched_port);
        run_bfs(110);
        load.probe((i + 2) % 3);
        run_bfs(110);
      end
    end else begin
      for (int i = 0; i < 14; i++) begin
        load.probe(i % 2);
        run_bfs(40);
      end
    end
    load.stop_traffic();
    load.drain();
    load.report(name);
  endtask

  virtual task final_checks();
    load.check_probes();
    if (load.kind == DL_SWEPT_POOL) load.check_pool();
    super.final_checks();
  endtask
endclass

`ifdef HFH_SWEPT_DUPLEX
// The uplink of the switched port stops two BFs before the disable and
// starts again at a random BF after the enable
class dl_swept_duplex_load extends dl_swept_load;
  ul_base_test ul;

  function new(dl_base_test test, ul_base_test ul);
    super.new(test, DL_SWEPT_FULL);
    this.ul = ul;
  endfunction

  virtual task before_off(int port);
    env.pcs_rx[port].stop();
    env.wait_cycles(2 * BF_CYCLES);
  endtask

  // The discontinuity count of a port started again is not specified
  virtual task after_on(int port);
    ul.expected_sequence[port] = -1;
    ul.start_port(port, 8'(draw.range(0, 149)), 8'(draw.range(0, 255)), -1, BEATS_BACK_TO_BACK);
  endtask
endclass

// The port switches of dl_swept_port_toggle with 64 uplink flows at N = 8
// and the MAC draining the uplink at 50 Gb/s
class dl_swept_duplex_test extends duplex_base_test;
  dl_swept_duplex_load load;

  function new(hfh_env env, string name);
    super.new(env, name);
    load = new(this, ul);
    env.cycle_limit = 400_000;
  endfunction

  virtual task body();
    int off_bfs[3];
    load.configure();
    dl.driver.line_rate = 1'b1;
    start();
    start_uplink();
    load.start_traffic();
    load.start_sampling();
    off_bfs = '{int'(load.draw.range(3, 8)), int'(load.draw.range(257, 300)),
                int'(load.draw.range(20, 60))};
    run_bfs(150);
    foreach (off_bfs[i]) begin
      load.switch_round(off_bfs[i]);
      run_bfs(230);
    end
    load.stop_traffic();
    load.drain();
    ul.stop_and_drain();
    load.report(name);
  endtask

  virtual task final_checks();
    load.check_played(load.switched_port);
    super.final_checks();
  endtask
endclass
`endif
