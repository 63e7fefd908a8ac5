// Early and late judgement around the first lock and numbering jumps
class dl_numbering_test extends dl_base_test;
  hfh_rng draw;
  int rounds = 6;  // TX_OFFSET jumps per run
  dl_message in_window[$];  // must be accepted and play
  dl_message outside[$];  // must count EARLY
  dl_message late_probes[$];  // must count LATE

  // Renumbering inside the beats under way
  int pulses = 24;
  int lead_bfs = 6;  // traffic target ahead of the port's BF
  int flow_list[$];
  longint next_bf[NUM_FLOWS];
  bit sending;
  bit paused;
  int withheld_starts[NUM_PORTS];
  int plain_starts[NUM_PORTS];
  localparam longint RENUMBER_CYCLES = 33;  // pulse to the new numbering

  function new(hfh_env env, string name);
    super.new(env, name);
    draw = new(env.seed, 331);
    void'($value$plusargs("NUMBERING_ROUNDS=%d", rounds));
    void'($value$plusargs("NUMBERING_PULSES=%d", pulses));
  endfunction

  virtual task body();
    case (name)
      "dl_numbering_back": jump_rounds(1'b1);
      "dl_numbering_forward": jump_rounds(1'b0);
      "dl_numbering_first_lock": first_lock(1'b0);
      "dl_numbering_first_lock_wide": first_lock(1'b1);
      "dl_numbering_withheld": withheld();
      default: dl.model.error($sformatf("test %s has no variant", name));
    endcase
  endtask

  function longint now();
    return longint'(env.cycle);
  endfunction

  // PLANNED JUDGEMENT
  // The model's check of a message alone in a frame on an idle link
  function dl_check_e planned(dl_message message, longint tlast, bit early);
    dl_frame probe = new(-1);
    probe.first_cycle = tlast - 1;
    probe.last_cycle = tlast;
    return early ? dl.model.early_check(message, probe) : dl.model.late_check(message, probe);
  endfunction

  function void expect_plan(dl_message message, longint tlast, dl_check_e late, dl_check_e early);
    dl_check_e late_seen = planned(message, tlast, 1'b0);
    dl_check_e early_seen = planned(message, tlast, 1'b1);
    if (late_seen != late || early_seen != early)
      dl.model.error($sformatf("%s with tlast in cycle %0d is planned late %s early %s, not %s %s",
                               message.describe(), tlast, late_seen.name(), early_seen.name(),
                               late.name(), early.name()));
  endfunction

  // First BF from abs_bf on whose message the model is sure to find early
  function longint first_early(int flow, longint abs_bf, longint tlast);
    dl_message message = new(-1);
    message.flow = flow;
    message.port = dl.model.flows[flow].port;
    message.data = new[dl.model.flows[flow].data_bytes()];
    for (longint a = abs_bf; a < abs_bf + 64; a++) begin
      message.abs_bf = a;
      if (planned(message, tlast, 1'b1) == DL_CHECK_YES) return a;
    end
    return abs_bf;
  endfunction

  function void expect_outcome(dl_message list[$], dl_outcome_e outcome);
    foreach (list[i]) begin
      if (list[i].mask != (dl_mask_t'(1) << outcome))
        dl.model.error($sformatf("%s judged %s, expected %s", list[i].describe(),
                                 dl_outcome_names(list[i].mask), outcome.name()));
    end
  endfunction

  // TX_OFFSET JUMPS
  // A port's BF start and BF number under another offset
  function longint start_with(longint offset, longint abs_bf);
    return dl.time_base.lock_cycle + (abs_bf - dl.time_base.lock_bf) * BF_CYCLES + offset;
  endfunction

  function longint bf_with(longint offset, longint cycle);
    return dl.time_base.lock_bf +
        dl_floor_div(cycle - dl.time_base.lock_cycle - offset, BF_CYCLES);
  endfunction

  // The write is placed so that the new numbering takes effect 8 to 80
  // cycles before one of its BF starts, which is then T. The cycles part of
  // the jump keeps the new BF starts 10 or more cycles away from the old
  // ones, so no start of the new numbering is withheld.
  task automatic jump(int port, bit back, int bfs, output longint first_bf,
                      output longint first_start);
    longint offset = dl.time_base.tx_offset[port];
    longint delta = longint'(bfs) * BF_CYCLES + longint'(draw.range(10, 77));
    longint value = back ? offset + delta : offset - delta;
    longint lead = longint'(draw.range(8, 80));
    longint at;
    longint ended;
    if (value < 0 || value >= RF_CYCLES)
      dl.model.error($sformatf("TX_OFFSET %0d out of range", value));
    first_bf = bf_with(value, now() + 160) + 1;
    first_start = start_with(value, first_bf);
    env.wait_until(first_start - lead - 35);

    at = now();
    dl.model.renumber(port, at);
    env.cfg.port[port].tx_offset = TX_OFFSET_W'(value);
    dl.time_base.tx_offset[port] = value;
    dl.model.ports[port].tx_offset = value;
    env.regs.write(HFH_TX_OFFSET(port), 32'(value));
    ended = now();
    if (ended + 33 > first_start - 4)
      dl.model.error($sformatf("TX_OFFSET write ended in cycle %0d, too late for BF start %0d",
                               ended, first_start));
    hfh_log::info($sformatf("TX_OFFSET of port %0d from %0d to %0d (%s %0d BFs), write ends in cycle %0d, T = %0d/%0d/%0d starts in cycle %0d",
                            port, offset, value, back ? "back" : "forward", bfs, ended,
                            dl_abs_rfn(first_bf), dl_abs_z(first_bf), dl_abs_x(first_bf),
                            first_start));
  endtask

  // One port at option 2 and one flow (w = 15, k = 2, N = 1). Each round
  // jumps the numbering and sends two messages alone in their frames, one
  // for T + 10, sure to be inside the window, and one sure to be early.
  // After a jump back the early one is for T + 262 and ends 45 to 60 cycles
  // after T begins, and T + 10 ends 40 cycles later. After a jump forward
  // T + 10 comes first, and the early one is for T + 262 or the first BF
  // after it that the model is sure to find early. The first forward jump
  // is longer than a ring, so that no limit left over from the old
  // numbering can hold T + 10.
  task automatic jump_rounds(bit back);
    longint offset_bfs = back ? 300 : 600 * rounds + 300;
    set_eth();
    set_port(0, 2, offset_bfs * BF_CYCLES + longint'(draw.range(0, 86)));
    set_flow(0, 0, 15, 2, 0);
    add_entry(0, 0);
    start();
    run_bfs(16);

    for (int round = 0; round < rounds; round++) begin
      longint first_bf;
      longint first_start;
      int bfs;
      int delay = int'(draw.range(45, 60));
      longint early_end;
      longint near_end;
      dl_message early;
      dl_message near;
      if (back) bfs = int'(draw.range(100, 400));
      else bfs = int'(draw.range(round == 0 ? 280 : 100, 600));
      jump(0, back, bfs, first_bf, first_start);

      early_end = first_start + delay + (back ? 0 : 40);
      near_end = first_start + delay + (back ? 40 : 0);
      early = single(0, back ? first_bf + 262 : first_early(0, first_bf + 262, early_end), early_end);
      near = single(0, first_bf + 10, near_end);
      expect_plan(early, early_end, DL_CHECK_NO, DL_CHECK_YES);
      expect_plan(near, near_end, DL_CHECK_NO, DL_CHECK_NO);
      outside.push_back(early);
      in_window.push_back(near);
      hfh_log::info($sformatf("round %0d: T + %0d ends %0d cycles and T + 10 %0d cycles after T begins",
                              round, early.abs_bf - first_bf, early_end - first_start,
                              near_end - first_start));

      // Past the BF where the early message would play a lap early
      env.wait_until(dl.time_base.port_start(0, early.abs_bf - 256 + 6));
      run_bfs(8);
    end
    finish_traffic();
  endtask

  // FIRST LOCK
  // Flows enabled and in the table before the first pulse, which locks at
  // radio frame 2 to 120. Each port's first BF T starts 40 to 80 cycles
  // after the pulse.
  task automatic first_lock(bit wide);
    int rfn = int'(draw.range(2, 120));
    longint first_bf[NUM_PORTS];
    longint first_start[NUM_PORTS];
    set_eth();
    if (!wide) begin
      set_port(0, 2, 300 * BF_CYCLES + longint'(draw.range(40, 80)));
      set_flow(0, 0, 15, 2, 0);
      add_entry(0, 0);
    end else begin
      for (int p = 0; p < NUM_PORTS; p++)
        set_port(p, 9, 300 * BF_CYCLES + longint'(draw.range(40, 80)));
      for (int f = 0; f < NUM_FLOWS; f++) begin
        set_flow(f, f / 16, 15, 2, 3);
        add_entry(f / 16, f);
      end
    end
    configure();
    if (check_capture) dl.open_capture("dl.pcap", "dl_model.jsonl");

    // Counters are at their reset values, so counting starts at the lock.
    // The playout's first BF T + 2 can fall inside a message of N BFs,
    // which may then count LOST or not.
    env.timing.start(env.cycle + 4, RFN_W'(rfn));
    while (!dl.time_base.locked) env.wait_cycles(1);
    lock_cycle = dl.time_base.lock_cycle;
    counters_cleared(lock_cycle);
    dl.counters_cleared(lock_cycle);
    foreach (dl.model.flows[f])
      if (dl.model.flows[f].enable)
        dl.model.start_lost(f, lock_cycle - 16 * BF_CYCLES, lock_cycle + 8);
    dl.start_checks(lock_cycle);
    foreach (first_bf[p]) begin
      if (!env.cfg.port[p].enable) continue;
      first_bf[p] = dl.time_base.port_bf_at(p, lock_cycle - 1) + 1;
      first_start[p] = dl.time_base.port_start(p, first_bf[p]);
      hfh_log::info($sformatf("locked at rfn %0d in cycle %0d, port %0d T = %0d/%0d/%0d starts in cycle %0d",
                              rfn, lock_cycle, p, dl_abs_rfn(first_bf[p]), dl_abs_z(first_bf[p]),
                              dl_abs_x(first_bf[p]), first_start[p]));
    end

    if (!wide) begin
      int delay = int'(draw.range(17, 110));
      dl_message message = single(0, first_bf[0] + 10, first_start[0] + delay);
      expect_plan(message, first_start[0] + delay, DL_CHECK_NO, DL_CHECK_NO);
      in_window.push_back(message);
      hfh_log::info($sformatf("T + 10 ends %0d cycles after T begins", delay));
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) wide_messages(p, first_bf[p], first_start[p]);
    end
    finish_traffic();

    foreach (first_bf[p]) begin
      if (env.cfg.port[p].enable && dl.monitors[p].first_start != first_start[p])
        dl.model.error($sformatf("port %0d began its first BF in cycle %0d, expected %0d", p,
                                 dl.monitors[p].first_start, first_start[p]));
    end
  endtask

  // Two messages of every flow of the port, 89 to 140 BFs ahead of T, in
  // frames of one to three messages that end 17 to 720 cycles after T begins
  task automatic wide_messages(int port, longint first_bf, longint first_start);
    dl_message made[$];
    for (int f = 16 * port; f < 16 * port + 16; f++) begin
      int slots[$];
      for (longint a = first_bf + 89; a <= first_bf + 140; a++)
        if (a % 8 == 0) slots.push_back(int'(a - first_bf));
      for (int i = 0; i < 2; i++) begin
        int pick = int'(draw.range(0, slots.size() - 1));
        dl_message message = dl.model.new_message(f, first_bf + slots[pick], traffic.next_seq[f]);
        traffic.next_seq[f] = (traffic.next_seq[f] + 1) & 'hffff;
        slots.delete(pick);
        made.push_back(message);
      end
    end
    for (int j = made.size() - 1; j > 0; j--) begin
      int k = int'(draw.range(0, j));
      dl_message keep = made[j];
      made[j] = made[k];
      made[k] = keep;
    end
    while (made.size() != 0) begin
      dl_message group[$];
      dl_frame frame;
      longint tlast = first_start + longint'(draw.range(17, 720));
      int count = int'(draw.range(1, 3));
      while (made.size() != 0 && group.size() < count) group.push_back(made.pop_front());
      frame = frame_of(group, 0);
      frame.build();
      frame.due_cycle = tlast - frame.beats() + 1;
      dl.driver.push(frame);
      foreach (group[i]) begin
        expect_plan(group[i], tlast, DL_CHECK_NO, DL_CHECK_NO);
        in_window.push_back(group[i]);
      end
    end
  endtask

  // RENUMBERING INSIDE THE BEATS UNDER WAY
  // An option-10 and an option-7A port with three flows each. Radio frame
  // pulses off schedule, 5 to 15 BFs apart, carry the present frame number,
  // so every port goes back to X = 0 at a random phase of its BF. Every BF
  // is compared across the jumps. A port's BFs start 36 to 60 (option 10)
  // or 36 to 44 (option 7A) cycles after a pulse, so that the new
  // numbering's first start can fall inside the beats of the BF under way
  // and is never within a cycle of the jump taking effect.
  task automatic withheld();
    longint previous;
    set_eth();
    set_port(0, 10, longint'(draw.range(0, 40)) * BF_CYCLES + longint'(draw.range(36, 60)));
    set_port(1, 11, longint'(draw.range(0, 40)) * BF_CYCLES + longint'(draw.range(36, 44)));
    for (int p = 0; p < 2; p++) begin
      set_flow(3 * p, p, 15, 2, 0);
      set_flow(3 * p + 1, p, 8, 2, 1);
      set_flow(3 * p + 2, p, 12, 4, 2);
    end
    for (int f = 0; f < 6; f++) begin
      add_entry(f / 3, f);
      flow_list.push_back(f);
    end
    dl.model.renumber_blackout = 1'b0;
    start();

    sending = 1'b1;
    fork
      send_loop();
    join_none
    run_bfs(lead_bfs + 4);
    previous = now();
    for (int i = 0; i < pulses; i++) begin
      longint at;
      longint target = previous + longint'(draw.range(5 * BF_CYCLES, 15 * BF_CYCLES));
      env.wait_until(target - 4 * BF_CYCLES);
      paused = 1'b1;
      commits_done();

      // A pulse that had to wait for a commit gets a random phase again
      if (now() >= target) target = now() + longint'(draw.range(0, BF_CYCLES - 1));
      env.wait_until(target);
      pulse_and_probe(at);
      flows_free(at);
      stored_discarded(at);
      line_idle();
      paused = 1'b0;
      previous = at;
    end
    run_bfs(lead_bfs + 10);
    sending = 1'b0;
    env.wait_cycles(BF_CYCLES);
    finish_traffic();
    for (int p = 0; p < 2; p++)
      hfh_log::info($sformatf("port %0d: first start withheld after %0d pulses, sent after %0d", p,
                              withheld_starts[p], plain_starts[p]));
    if (withheld_starts[0] == 0)
      dl.model.error("no pulse put a first start inside the beats of port 0");
  endtask

  // Once per BF, every flow's messages up to lead_bfs ahead in one frame.
  // After a jump or a pause a flow starts again at the lead, so every
  // message ends more than 200 cycles before its BF begins and is never late.
  task automatic send_loop();
    while (sending) begin
      dl_message due[$];
      if (!paused) begin
        foreach (flow_list[i]) begin
          int f = flow_list[i];
          int n = dl.model.flows[f].n();
          longint bf = port_bf(dl.model.flows[f].port);
          if (next_bf[f] < bf + lead_bfs || next_bf[f] > bf + lead_bfs + n)
            next_bf[f] = ((bf + lead_bfs + n - 1) / n) * n;
          while (next_bf[f] <= bf + lead_bfs) begin
            due.push_back(dl.model.new_message(f, next_bf[f], traffic.next_seq[f]));
            traffic.next_seq[f] = (traffic.next_seq[f] + 1) & 'hffff;
            next_bf[f] += n;
          end
        end
      end
      if (due.size() != 0) dl.driver.push(frame_of(due, now()));
      env.wait_cycles(BF_CYCLES);
    end
  endtask

  // A pulse, then a message of the N = 1 flow of each port for T + 2, sent
  // where it is sure to be late. When T is withheld, T + 1 and T + 2 are the
  // two BFs prepared under the old numbering, so T + 2 is late from the
  // cycle the new numbering takes effect. Otherwise it is late once T has
  // begun. The frame starts at least 49 cycles after the pulse, where the
  // model judges it against the new numbering alone.
  task automatic pulse_and_probe(output longint at);
    int jumps = dl.timing.jumps;
    string text = "";
    env.timing.pulse_now(RFN_W'(dl_abs_rfn(dl.time_base.local_bf(now() + 1))));
    while (dl.timing.jumps == jumps) env.wait_cycles(1);
    at = dl.model.renumbered_at[0][$];
    for (int p = 0; p < 2; p++) begin
      longint effective = at + 33;
      longint first = dl.time_base.port_bf_at(p, effective - 1) + 1;
      longint first_start = dl.time_base.port_start(p, first);
      longint sent = dl.model.first_sent_bf[p];
      longint from;
      longint tlast;
      dl_message probe;
      if (sent < 0) begin
        text = {text, $sformatf(", port %0d T starts %0d cycles after the pulse, not probed", p,
                                first_start - at)};
        continue;
      end
      if (sent == first + 1) withheld_starts[p]++;
      else plain_starts[p]++;
      from = (sent == first + 1) ? effective + 8 : first_start + 4;
      if (from < at + 51) from = at + 51;
      tlast = longint'(draw.range(int'(from - at), int'(first_start + BF_CYCLES - 8 - at))) + at;
      probe = single(3 * p, first + 2, tlast);
      expect_plan(probe, tlast, DL_CHECK_YES, DL_CHECK_NO);
      late_probes.push_back(probe);
      text = {text, $sformatf(", port %0d T starts %0d cycles after the pulse%s, T + 2 ends %0d cycles after",
                              p, first_start - at, sent == first + 1 ? " and is withheld" : "",
                              tlast - at)};
    end
    hfh_log::info($sformatf("pulse in cycle %0d%s", at, text));

    // BFs of the old numbering are sent until the jump takes effect, the
    // one under way to its last beat
    env.wait_until(at + 33 + 48 + 4);
    for (int p = 0; p < 2; p++) dl.model.forget_played(p);
  endtask

  // AROUND EACH PULSE
  // The pulse waits until every frame sent has surely committed and lies
  // outside the model's band around a renumbering. No message is then
  // between its checks and its commit at the jump, and its outcome is exact.
  task automatic commits_done();
    while (!dl.driver.idle()) env.wait_cycles(1);
    if (dl.model.frames.size() != 0) begin
      dl_frame last = dl.model.frames[$];
      env.wait_until(last.last_cycle + dl.model.slack_of(last) + 41);
    end
  endtask

  // Traffic resumes once the probes have gone and the line is empty, so the
  // next frame never queues behind them
  task automatic line_idle();
    while (!dl.driver.idle()) env.wait_cycles(1);
    env.wait_until(dl.driver.previous_tlast + 2 * dl.driver.previous_beats + 33);
  endtask

  // Every message stored at the jump was discarded without being played, so
  // none of them can make a later message for the same BF number a duplicate
  function void stored_discarded(longint renumbered);
    foreach (dl.model.messages[i]) begin
      dl_message message = dl.model.messages[i];
      dl_frame frame = dl.model.frames_by_id(message.frame_id);
      if (frame == null || frame.last_cycle >= renumbered) continue;
      if (message.mask[DL_ACCEPTED] && message.discard == DL_CHECK_MAYBE)
        message.discard = DL_CHECK_YES;
    end
  endfunction

  // Commits are dropped uncounted from the jump until FLOW_BUSY clears. A
  // frame that surely committed before the new numbering took effect, or
  // that ended after the bit cleared, counts as judged.
  task automatic flows_free(longint renumbered);
    bit [31:0] value;
    longint cleared;
    longint effective = renumbered + RENUMBER_CYCLES;
    foreach (flow_list[i]) begin
      do dl.read(HFH_DL_FLOW(flow_list[i]), value);
      while ((value & HFH_FLOW_BUSY_MASK) != 0 && now() - renumbered < 20_000);
      if (value & HFH_FLOW_BUSY_MASK)
        dl.model.error($sformatf("FLOW_BUSY of flow %0d still set 20,000 cycles after the pulse",
                                 flow_list[i]));
    end
    cleared = now() + 8;
    foreach (dl.model.messages[i]) begin
      dl_message message = dl.model.messages[i];
      dl_frame frame = dl.model.frames_by_id(message.frame_id);
      if (frame == null || frame.last_cycle + dl.model.slack_of(frame) < effective ||
          frame.last_cycle > cleared) continue;
      if (!message.mask[DL_ACCEPTED]) continue;
      message.mask[DL_DISCARDED] = 1'b1;
      if (message.discard == DL_CHECK_NO) message.discard = DL_CHECK_MAYBE;
      message.discard_lost = DL_CHECK_MAYBE;
    end
  endtask

  // CHECKS
  // With no frame near a pulse, every message of the withheld test has one
  // outcome, so ACCEPTED must match the model exactly
  function void accepted_exact();
    foreach (flow_list[i]) begin
      int f = flow_list[i];
      longint lo;
      longint hi;
      dl.model.expected_flow(f, DL_ACCEPTED, lo, hi);
      if (lo == hi) continue;
      dl.model.error($sformatf("flow %0d: ACCEPTED left open from %0d to %0d", f, lo, hi));
      foreach (dl.model.messages[j]) begin
        dl_message message = dl.model.messages[j];
        if (message.flow == f && message.mask[DL_ACCEPTED] &&
            message.mask != (dl_mask_t'(1) << DL_ACCEPTED))
          hfh_log::info($sformatf("%s judged %s", message.describe(),
                                  dl_outcome_names(message.mask)));
      end
    end
  endfunction

  virtual task final_checks();
    expect_outcome(in_window, DL_ACCEPTED);
    expect_outcome(outside, DL_EARLY);
    expect_outcome(late_probes, DL_LATE);
    if (name == "dl_numbering_withheld") accepted_exact();
    super.final_checks();
  endtask
endclass
