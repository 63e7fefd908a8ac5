// Messages that arrive before a port's numbering has begun
class dl_prelock_test extends dl_base_test;
  hfh_rng draw;
  int rfn;  // of the first pulse
  longint pulse_cycle;
  longint first_bf[NUM_PORTS];
  longint first_start[NUM_PORTS];
  int late_port = -1;  // enabled between the pulse and its first BF start
  longint enabled_at = -1;
  int write_cycles = 3;  // call of an APB write to its end

  // Probes, each with its kind, in arrival order
  dl_message probes[$];
  int kinds[$];
  dl_frame probe_frames[$];  // alone on the line
  bit taken[longint];

  localparam int KIND_BEHIND = 0;  // before T+3, late whenever judged
  localparam int KIND_NEAR = 1;  // T+3 to T+8, rounded up to N
  localparam int KIND_INSIDE = 2;  // T+20 to T+100, inside the window once T has begun
  localparam int KIND_BEYOND = 3;  // past the early limit once T has begun
  localparam int KIND_BEFORE_LOCK = 4;  // sent before the pulse

  function new(hfh_env env, string name);
    super.new(env, name);
    draw = new(env.seed, 351);
  endfunction

  virtual task body();
    case (name)
      "dl_prelock_before": before_test();
      "dl_prelock_window": window_test();
      default: dl.model.error($sformatf("test %s has no variant", name));
    endcase
  endtask

  function longint now();
    return longint'(env.cycle);
  endfunction

  // SETUP
  // Ports 0 to 3 at options 2, 3, 1 and 5 with N from 1 to 16. The ports
  // draw their first BF start from four ranges after the pulse, one each
  // in a shuffled order: 87 to 117 cycles (the start 0 to 30 cycles after
  // the pulse is withheld), 36 to 55, 56 to 70 and 71 to 86.
  function void four_ports();
    int options[NUM_PORTS] = '{2, 3, 1, 5};
    int phase_low[NUM_PORTS] = '{0, 36, 56, 71};
    int phase_high[NUM_PORTS] = '{30, 55, 70, 86};
    int order[NUM_PORTS] = '{0, 1, 2, 3};
    for (int i = NUM_PORTS - 1; i > 0; i--) begin
      int j = int'(draw.range(0, i));
      int keep = order[i];
      order[i] = order[j];
      order[j] = keep;
    end
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int range = order[p];
      set_port(p, options[p], longint'(draw.range(0, 40)) * BF_CYCLES +
                              longint'(draw.range(phase_low[range], phase_high[range])));
    end
    set_flow(0, 0, 15, 2, 0);
    set_flow(1, 0, 12, 3, 3);
    set_flow(2, 0, 8, 2, 2);
    set_flow(3, 1, 15, 2, 1);
    set_flow(4, 1, 16, 4, 4);
    set_flow(5, 2, 10, 2, 0);
    set_flow(6, 2, 9, 2, 3);
    set_flow(7, 3, 15, 6, 3);
    set_flow(8, 3, 20, 4, 2);
    for (int f = 0; f < 9; f++) add_entry(int'(env.cfg.dl_flow[f].port), f);

    // Any frame number but one whose low byte is that of radio frame 0
    rfn = int'(draw.range(1, 4095));
    if (rfn % 256 == 0) rfn++;
  endfunction

  // The port enabled late gets its option and ring before the table check
  virtual task configure();
    if (late_port >= 0) env.regs.write_port(late_port);
    dl.configure();
    if (check_capture) dl.open_capture("dl.pcap", "dl_model.jsonl");
  endtask

  // Each port's first BF T and its start for a pulse in the given cycle
  function void plan_first(longint pulse, bit show = 1'b1);
    longint lock_bf = dl_abs_bf(rfn, 0, 0);
    foreach (first_bf[p]) begin
      longint offset = longint'(env.cfg.port[p].tx_offset);
      first_bf[p] = lock_bf + dl_floor_div(33 - offset, BF_CYCLES) + 1;
      first_start[p] = pulse + (first_bf[p] - lock_bf) * BF_CYCLES + offset;
      if (show)
        hfh_log::info($sformatf("port %0d: TX_OFFSET %0d, T = %0d/%0d/%0d starts %0d cycles after the pulse",
                              p, offset, dl_abs_rfn(first_bf[p]), dl_abs_z(first_bf[p]),
                              dl_abs_x(first_bf[p]), first_start[p] - pulse));
    end
  endfunction

  function longint last_first_start();
    longint last = 0;
    foreach (first_start[p]) if (first_start[p] > last) last = first_start[p];
    return last;
  endfunction

  // The first pulse in the planned cycle, then checks of every BF sent. LOST
  // counts from the begin of the message that holds T+2, which may count
  // LOST or not.
  task automatic lock();
    dl.time_base.pulse_not_before = pulse_cycle;
    env.timing.start(pulse_cycle, RFN_W'(rfn));
    while (!dl.time_base.locked) env.wait_cycles(1);
    lock_cycle = dl.time_base.lock_cycle;
    if (lock_cycle != pulse_cycle)
      dl.model.error($sformatf("locked in cycle %0d, pulse planned for %0d", lock_cycle, pulse_cycle));
    foreach (first_bf[p]) begin
      longint low;
      longint high;
      longint bf;
      dl.time_base.first_start_span(p, low, high, bf);
      if (low != first_start[p] || high != low || bf != first_bf[p])
        dl.model.error($sformatf("port %0d: the model's first start %0d to %0d differs from %0d",
                                 p, low, high, first_start[p]));
      if (p == late_port) continue;
      dl.monitors[p].check_from = lock_cycle;
    end
    foreach (dl.model.flows[f]) begin
      int port = dl.model.flows[f].port;
      int n = dl.model.flows[f].n();
      longint holder = ((first_bf[port] + 2) / n) * n;
      if (!dl.model.flows[f].enable) continue;
      dl.model.start_lost(f, dl.model.begin_cycle(port, holder), first_start[port] + 8);
    end
  endtask

  // PROBES
  function longint round_up(longint abs_bf, int n);
    return ((abs_bf + n - 1) / n) * n;
  endfunction

  // A BF of the given kind for the flow that no probe has taken, -1 when
  // none was found
  function longint pick_bf(int flow, int kind);
    int port = dl.model.flows[flow].port;
    int n = dl.model.flows[flow].n();
    longint t = first_bf[port];
    for (int attempt = 0; attempt < 40; attempt++) begin
      longint a;
      case (kind)
        KIND_BEHIND: a = ((t - 2 + longint'(draw.range(0, 4))) / n) * n;
        KIND_NEAR: a = round_up(t + 3 + longint'(draw.range(0, 5)), n);
        KIND_INSIDE: a = round_up(t + 20 + longint'(draw.range(0, 80)), n);
        default: a = round_up(t + 290 + longint'(draw.range(0, 30)), n);
      endcase
      if (!taken.exists(dl.model.group_key(flow, a))) return a;
    end
    return -1;
  endfunction

  function dl_message probe(int flow, longint abs_bf, int kind);
    dl_message message = dl.model.new_message(flow, abs_bf, traffic.next_seq[flow]);
    traffic.next_seq[flow] = (traffic.next_seq[flow] + 1) & 'hffff;
    taken[dl.model.group_key(flow, abs_bf)] = 1'b1;
    probes.push_back(message);
    kinds.push_back(kind);
    return message;
  endfunction

  // A frame due in the next cycle starts then and finds the ingress FIFO
  // empty, as far as the driver can tell
  function bit line_clear();
    if (dl.driver.current != null) return 1'b0;
    if (dl.driver.pending.size() != 0 && dl.driver.pending[0].due_cycle <= now() + 1) return 1'b0;
    return now() + 1 >= dl.driver.previous_tlast + 2 * dl.driver.previous_beats + 33;
  endfunction

  task automatic send_alone(dl_message made[$]);
    dl_frame frame;
    while (!line_clear()) env.wait_cycles(1);
    frame = frame_of(made, now() + 1);
    dl.driver.push(frame);
    probe_frames.push_back(frame);
    env.wait_cycles(1);
  endtask

  // A frame right behind the one on the line, 0 to 8 cycles after its last
  // beat, so that it may wait in the ingress FIFO
  task automatic send_close(dl_message made[$]);
    dl_frame frame;
    while (dl.driver.current != null || dl.driver.pending.size() != 0) env.wait_cycles(1);
    env.wait_cycles(longint'(draw.range(0, 8)));
    frame = frame_of(made, now() + 1);
    dl.driver.push(frame);
    env.wait_cycles(1);
  endtask

  // BEFORE THE LOCK
  // Every flow gets messages for radio frame 0, Z = 0: three with X up to
  // 40, inside the window of a play position at reset, and two with X from
  // 41 to 200. Three go to BFs T+3 to T+40 of the planned lock, one to T+41
  // to T+200, one past the early limit from T and one to a random BF.
  function void before_lock_messages(ref dl_message made[$]);
    foreach (dl.model.flows[f]) begin
      int port = dl.model.flows[f].port;
      int n = dl.model.flows[f].n();
      longint targets[$];
      if (!dl.model.flows[f].enable) continue;
      repeat (3) targets.push_back(dl_abs_bf(0, 0, draw.range(0, 40)));
      repeat (2) targets.push_back(dl_abs_bf(0, 0, draw.range(41, 200)));
      repeat (3) targets.push_back(first_bf[port] + 3 + longint'(draw.range(0, 37)));
      targets.push_back(first_bf[port] + 41 + longint'(draw.range(0, 159)));
      targets.push_back(first_bf[port] + 262 + longint'(draw.range(0, 38)));
      targets.push_back(dl_abs_bf(draw.range(0, 4095), draw.range(0, 149), draw.range(0, 255)));
      foreach (targets[i]) begin
        longint a = (targets[i] / n) * n;
        while (taken.exists(dl.model.group_key(f, a))) a += n;
        made.push_back(probe(f, a, KIND_BEFORE_LOCK));
      end
    end
    for (int j = made.size() - 1; j > 0; j--) begin
      int k = int'(draw.range(0, j));
      dl_message keep = made[j];
      made[j] = made[k];
      made[k] = keep;
    end
  endfunction

  // Every port and flow enabled, messages in frames of one to four alone on
  // the line, then the first pulse 300 to 500 cycles after the last frame.
  // Traffic for every flow follows from BFs that begin once every port has
  // started, and the run goes 400 BFs past the lock, so each BF number of
  // the messages sent before it comes round at least once.
  task automatic before_test();
    dl_message made[$];
    four_ports();
    configure();
    dl.time_base.pulse_not_before = 64'h7fff_ffff_ffff_ffff;
    plan_first(0, 1'b0);
    before_lock_messages(made);
    while (made.size() != 0) begin
      dl_message group[$];
      int count = int'(draw.range(1, 4));
      while (made.size() != 0 && group.size() < count) group.push_back(made.pop_front());
      send_alone(group);
    end
    while (!dl.driver.idle()) env.wait_cycles(1);

    pulse_cycle = now() + longint'(draw.range(300, 500));
    foreach (probe_frames[i])
      if (dl.model.judged_until(probe_frames[i]) >= pulse_cycle + 32)
        dl.model.error($sformatf("frame %0d may be checked after the lock", probe_frames[i].id));
    plan_first(pulse_cycle);
    lock();
    hfh_log::info($sformatf("%0d messages in %0d frames before the pulse in cycle %0d, rfn %0d",
                            probes.size(), probe_frames.size(), pulse_cycle, rfn));

    traffic.lead_min = 4 * BF_CYCLES;
    traffic.lead_max = 12 * BF_CYCLES;
    traffic.use_enabled_flows();
    traffic.make(last_first_start() + 200 + traffic.lead_max, lock_cycle + 400 * BF_CYCLES);
    bfs = 400;
    finish_traffic();
  endtask

  // BETWEEN THE PULSE AND THE FIRST START
  // One port, drawn per seed, is enabled between the cycle after the pulse
  // and 16 cycles before its first start. From 0 to 20 cycles after the
  // pulse until the last port's first start, frames of one or two probes
  // follow each other closely. Then frames of one to three probes go out
  // alone on the line until 400 cycles after that start.
  task automatic window_test();
    longint until_cycle;
    four_ports();
    late_port = int'(draw.range(0, NUM_PORTS - 1));
    env.cfg.port[late_port].enable = 1'b0;
    configure();
    pulse_cycle = now() + longint'(draw.range(50, 136));
    plan_first(pulse_cycle);
    fork
      lock();
      enable_late();
    join_none
    env.wait_until(pulse_cycle + longint'(draw.range(0, 20)));
    until_cycle = last_first_start() + 400;
    while (now() < until_cycle) begin
      dl_message made[$];
      bit close = now() < last_first_start();
      repeat (close ? draw.range(1, 2) : draw.range(1, 3)) begin
        int flow = int'(draw.range(0, 8));
        int roll = int'(draw.range(0, 99));
        int kind = (roll < 20) ? KIND_BEHIND : (roll < 35) ? KIND_NEAR :
            (roll < 85) ? KIND_INSIDE : KIND_BEYOND;
        longint a = pick_bf(flow, kind);
        if (a >= 0) made.push_back(probe(flow, a, kind));
      end
      if (made.size() == 0) continue;
      if (close) send_close(made);
      else send_alone(made);
    end
    while (!dl.time_base.locked || enabled_at < 0) env.wait_cycles(1);
    bfs = 150;
    finish_traffic();
  endtask

  task automatic enable_late();
    int p = late_port;
    longint target = pulse_cycle + 1 +
        longint'(draw.range(0, int'(first_start[p] - 13 - write_cycles - pulse_cycle - 1)));
    env.wait_until(target);
    env.regs.write(HFH_PORT_CTRL(p), (32'(1) << HFH_PORT_CTRL_ENABLE_SHIFT) |
                                     (32'(env.cfg.port[p].option) << HFH_PORT_CTRL_OPTION_SHIFT));
    enabled_at = now();
    env.regs.port_on[p] = 1'b1;
    env.cfg.port[p].enable = 1'b1;
    dl.model.ports[p].enable = 1'b1;
    dl.model.port_switched(p, enabled_at);
    dl.monitors[p].check_from = enabled_at;
    hfh_log::info($sformatf("port %0d enabled in cycle %0d, %0d cycles after the pulse and %0d before its first start",
                            p, enabled_at, enabled_at - pulse_cycle, first_start[p] - enabled_at));
    if (enabled_at + dl.model.switch_margin >= first_start[p])
      dl.model.error($sformatf("port %0d enabled too late for its first start", p));
    wait_free(p);
  endtask

  // The enable discards what the port's flows stored and sets FLOW_BUSY, so
  // a commit may be dropped uncounted until every flow reads clear
  task automatic wait_free(int port);
    longint limit = enabled_at + 1 + dl.model.busy_bound(port) + dl.model.busy_slack;
    longint free_at;
    foreach (dl.model.flows[f]) begin
      bit [31:0] value;
      bit reported;
      if (!dl.model.flows[f].enable || dl.model.flows[f].port != port) continue;
      do begin
        longint began = now();
        dl.read(HFH_DL_FLOW(f), value);
        if ((value & HFH_FLOW_BUSY_MASK) != 0 && began > limit && !reported) begin
          dl.model.error($sformatf("FLOW_BUSY of flow %0d still set %0d cycles after the enable",
                                   f, began - enabled_at));
          reported = 1'b1;
        end
      end while ((value & HFH_FLOW_BUSY_MASK) != 0 && now() - enabled_at < 50_000);
    end
    free_at = now() + 1;
    if (dl.model.switch_busy[port][$] > free_at) dl.model.switch_busy[port][$] = free_at;
    hfh_log::info($sformatf("flows of port %0d free %0d cycles after the enable", port,
                            free_at - enabled_at));
  endtask

  // CHECKS
  function string kind_name(int kind);
    case (kind)
      KIND_BEHIND: return "behind T+3";
      KIND_NEAR: return "near T+3";
      KIND_INSIDE: return "inside the window";
      KIND_BEYOND: return "past the early limit";
      default: return "before the lock";
    endcase
  endfunction

  function void expect_mask(dl_message message, int kind, dl_mask_t wanted, string when);
    dl_frame frame = dl.model.frames_by_id(message.frame_id);
    if (message.mask == wanted) return;
    dl.model.error($sformatf("%s (%s, frame %0d cycles %0d to %0d, port %0d T starts %0d) judged %s, expected %s %s",
                             message.describe(), kind_name(kind), frame.id, frame.first_cycle,
                             frame.last_cycle, message.port, first_start[message.port],
                             dl_outcome_names(message.mask), dl_outcome_names(wanted), when));
  endfunction

  // Outcomes by the side of the first start on which each probe's checks
  // fall, except for those that the enable may drop uncounted. Across it, a message that the numbering is sure to accept counts
  // LATE or is accepted and plays, and since messages are checked in
  // arrival order no LATE one of a port may follow an accepted one.
  function void check_probes();
    dl_mask_t late = dl_mask_t'(1) << DL_LATE;
    dl_mask_t accepted = dl_mask_t'(1) << DL_ACCEPTED;
    dl_mask_t early = dl_mask_t'(1) << DL_EARLY;
    dl_message accepted_first[NUM_PORTS];
    longint late_last[NUM_PORTS];
    longint accepted_from[NUM_PORTS];
    int sides[3];
    int dropped;  // may have been dropped uncounted at the enable
    foreach (late_last[p]) begin
      late_last[p] = -1_000_000;
      accepted_from[p] = -1_000_000;
    end
    foreach (probes[i]) begin
      dl_message message = probes[i];
      dl_frame frame = dl.model.frames_by_id(message.frame_id);
      int port = message.port;
      longint first;
      int side;
      bit sure;  // accepted when judged against the numbering
      if (frame == null) begin
        dl.model.error($sformatf("%s was never sent", message.describe()));
        continue;
      end
      side = dl.model.start_side(port, frame, first);
      sides[side + 1]++;
      if (message.mask[DL_DISCARDED]) begin
        dropped++;
        continue;
      end
      sure = dl.model.running_late(message, frame) == DL_CHECK_NO &&
          dl.model.running_early(message, frame) == DL_CHECK_NO;
      if (side < 0 || kinds[i] == KIND_BEHIND) begin
        expect_mask(message, kinds[i], late, "");
      end else if (kinds[i] == KIND_INSIDE && side > 0 && sure) begin
        expect_mask(message, kinds[i], accepted, "after the first start");
        if (!message.played) dl.model.error($sformatf("%s never played", message.describe()));
      end else if (kinds[i] == KIND_BEYOND && side > 0 &&
                   dl.model.running_early(message, frame) == DL_CHECK_YES) begin
        expect_mask(message, kinds[i], early, "after the first start");
      end else if (kinds[i] == KIND_INSIDE && sure) begin
        if (message.mask != late && !(message.mask == accepted && message.played))
          expect_mask(message, kinds[i], late, "or accepted and played");
      end
      if (kinds[i] != KIND_INSIDE || !sure) continue;
      if (message.mask == accepted && accepted_first[port] == null) begin
        accepted_first[port] = message;
        accepted_from[port] = frame.first_cycle - first_start[port];
      end
      if (message.mask == late) begin
        late_last[port] = frame.last_cycle - first_start[port];
        if (accepted_first[port] != null)
          dl.model.error($sformatf("%s counted LATE after %s was accepted", message.describe(),
                                   accepted_first[port].describe()));
      end
    end
    hfh_log::info($sformatf("probes checked before, across and after the first start: %0d, %0d, %0d, %0d of them near the enable",
                            sides[0], sides[1], sides[2], dropped));
    if (late_port >= 0) foreach (late_last[p]) begin
      string text = $sformatf("port %0d: probes inside the window", p);
      if (late_last[p] > -1_000_000)
        text = {text, $sformatf(", the last LATE one ends %0d cycles after T starts", late_last[p])};
      if (accepted_first[p] != null)
        text = {text, $sformatf(", the first accepted one begins %0d cycles after", accepted_from[p])};
      hfh_log::info(text);
    end
  endfunction

  virtual task final_checks();
    foreach (probe_frames[i]) begin
      dl_frame frame = probe_frames[i];
      if (frame.queued || frame.first_cycle > frame.due_cycle + 2)
        dl.model.error($sformatf("probe frame %0d started in cycle %0d, due %0d%s", frame.id,
                                 frame.first_cycle, frame.due_cycle,
                                 frame.queued ? ", behind another frame" : ""));
    end
    check_probes();
    foreach (first_start[p])
      if (dl.monitors[p].first_start != first_start[p])
        dl.model.error($sformatf("port %0d began its first BF in cycle %0d, expected %0d", p,
                                 dl.monitors[p].first_start, first_start[p]));
    super.final_checks();
  endtask
endclass
