// Every radio frame pulse at the pins, so that local BFs can be numbered
// across resynchronizations. Each pulse begins a local BF.
class ul_pulse_log extends hfh_component;
  virtual hfh_top_if vif;
  longint unsigned   pulse[$];
  longint unsigned   first_bf[$];  // local BF that begins with each pulse

  function new(virtual hfh_top_if vif);
    super.new("pulse_log");
    this.vif = vif;
  endfunction

  virtual function void sample(longint unsigned cycle);
    if (vif.rst_n !== 1'b1 || vif.tu_hfh_rf_start !== 1'b1) return;
    if (pulse.size() == 0) first_bf.push_back(0);
    else first_bf.push_back(first_bf[$] + (cycle - pulse[$] + BF_CYCLES - 1) / BF_CYCLES);
    pulse.push_back(cycle);
  endfunction

  virtual function void reset();
    pulse.delete();
    first_bf.delete();
  endfunction

  // Last pulse at or before a cycle, -1 before the first
  function int last_pulse(longint unsigned cycle);
    int low;
    int high;
    low = 0;
    high = pulse.size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (pulse[middle] <= cycle) low = middle + 1;
      else high = middle;
    end
    return low - 1;
  endfunction

  function longint local_bf(longint unsigned cycle);
    int index;
    index = last_pulse(cycle);
    if (index < 0) return -1;
    return longint'(first_bf[index] + (cycle - pulse[index]) / BF_CYCLES);
  endfunction

  // The same if the BF cut short by a pulse ran on into the pulse's BF, only
  // to show which outcomes hang on that BF
  function longint merged_bf(longint unsigned cycle);
    int index;
    longint count;
    index = last_pulse(cycle);
    if (index < 0) return -1;
    count = 0;
    for (int i = 1; i <= index; i++) count += longint'((pulse[i] - pulse[i-1]) / BF_CYCLES);
    return count + longint'((cycle - pulse[index]) / BF_CYCLES);
  endfunction

  // First cycle of the next local BF after a cycle
  function longint unsigned next_boundary(longint unsigned cycle);
    int index;
    index = last_pulse(cycle);
    return pulse[index] + ((cycle - pulse[index]) / BF_CYCLES + 1) * BF_CYCLES;
  endfunction

  function int unsigned pulses_in(longint unsigned after, longint unsigned upto);
    return int'(last_pulse(upto) - last_pulse(after));
  endfunction
endclass

// First offer of each uplink frame's first beat. It is placed ahead of the MAC
// model so that the offer is queued before the frame ends.
class ul_offer_log extends hfh_component;
  virtual hfh_top_if vif;
  hfh_mac_tx_model   mac;
  hfh_ul_scoreboard  scoreboard;
  bit                open;

  function new(virtual hfh_top_if vif, hfh_mac_tx_model mac, hfh_ul_scoreboard scoreboard);
    super.new("offer_log");
    this.vif = vif;
    this.mac = mac;
    this.scoreboard = scoreboard;
  endfunction

  virtual function void sample(longint unsigned cycle);
    if (vif.rst_n !== 1'b1) begin
      open = 1'b0;
      return;
    end
    if (vif.hfh_mac_tx_tvalid !== 1'b1) return;
    if (!open) scoreboard.offered.push_back(cycle);
    open = !(mac.ready && vif.hfh_mac_tx_tlast === 1'b1);
  endfunction
endclass

// Where each uplink message starts, by the tag its frame carries
class ul_message_log extends hfh_frame_listener;
  int unsigned     flow[$];
  longint unsigned beat[$];  // taken with the message's first byte
  int unsigned     position[$];  // first byte in the frame
  int unsigned     frame[$];
  longint unsigned frame_beat[$];  // first beat of the frame taken
  longint unsigned beat_before[$];  // beats next to the first byte's, 0 where there is none
  longint unsigned beat_after[$];
  bit              has_tag[$];

  virtual function void frame_done(hfh_eth_frame frame_seen);
    int unsigned at;
    bit tag;
    tag = frame_seen.data.size() >= 18 && frame_seen.data[12] == 8'h81 &&
          frame_seen.data[13] == 8'h00;
    at = tag ? 18 : 14;
    while (at + 12 <= frame_seen.data.size()) begin
      flow.push_back(frame_seen.data[at+4]);
      beat.push_back(frame_seen.byte_cycle(at));
      position.push_back(at);
      frame.push_back(frame_seen.index);
      frame_beat.push_back(frame_seen.beat_cycle[0]);
      beat_before.push_back(at >= AXIS_BYTES ? frame_seen.byte_cycle(at - AXIS_BYTES) : 0);
      beat_after.push_back(at / AXIS_BYTES + 1 < frame_seen.beat_cycle.size() ?
                           frame_seen.byte_cycle(at + AXIS_BYTES) : 0);
      has_tag.push_back(tag);
      if (!frame_seen.data[at][0]) break;
      at += 4 + {frame_seen.data[at+2], frame_seen.data[at+3]};
      while ((at - (tag ? 18 : 14)) % 4 != 0) at++;
    end
  endfunction

  function void show(int unsigned which, longint unsigned from, longint unsigned to);
    foreach (flow[i])
      if (flow[i] == which && beat[i] >= from && beat[i] <= to)
        hfh_log::info($sformatf("  flow %0d: frame %0d byte %0d%s, first byte taken in cycle %0d, frame from cycle %0d",
                                which, frame[i], position[i], has_tag[i] ? " (tagged)" : "",
                                beat[i], frame_beat[i]));
  endfunction
endclass

// The uplink stream cycle by cycle over a span given as +UL_TRACE=<from>:<to>
class ul_stream_trace extends hfh_component;
  virtual hfh_top_if vif;
  longint unsigned   from;
  longint unsigned   to;

  function new(virtual hfh_top_if vif, longint unsigned from, longint unsigned to);
    super.new("stream_trace");
    this.vif = vif;
    this.from = from;
    this.to = to;
  endfunction

  virtual function void sample(longint unsigned cycle);
    if (cycle < from || cycle > to) return;
    hfh_log::info($sformatf("tvalid %b tready %b tlast %b, APB %b%b%b 0x%04x ready %b, pulse %b",
                            vif.hfh_mac_tx_tvalid, vif.mac_hfh_tx_tready, vif.hfh_mac_tx_tlast,
                            vif.apb_hfh_psel, vif.apb_hfh_penable, vif.apb_hfh_pwrite,
                            vif.apb_hfh_paddr, vif.hfh_apb_pready, vif.tu_hfh_rf_start));
  endfunction
endclass

// Per-flow counter reads from one APB thread, checked at the end against the
// events sure to be counted by each read and those that may be
class ul_counter_read_test extends ul_base_test;
  int unsigned     flows[$];  // flows in use
  bit              reading;
  bit              bus_on;
  bit              bus_busy;
  int unsigned     next_read;

  // READ LOG
  int unsigned     read_flow[$];
  int unsigned     read_counter[$];
  longint unsigned read_cycle[$];  // first access cycle
  int unsigned     read_value[$];

  function new(hfh_env env, string name);
    string span;
    longint unsigned from;
    longint unsigned to;
    ul_stream_trace trace;
    super.new(env, name);
    if ($value$plusargs("UL_TRACE=%s", span) && $sscanf(span, "%d:%d", from, to) == 2) begin
      trace = new(env.vif, from, to);
      env.add(trace);
    end
  endfunction

  // Writes the test must place between reads
  virtual task bus_step();
  endtask

  task automatic start_bus();
    bus_on = 1'b1;
    bus_busy = 1'b1;
    fork
      begin
        while (bus_on) begin
          bus_step();
          if (reading) read_next();
          else env.wait_cycles(1);
        end
        bus_busy = 1'b0;
      end
    join_none
  endtask

  task automatic stop_bus();
    bus_on = 1'b0;
    while (bus_busy) env.wait_cycles(1);
  endtask

  // SENT, DEADLINE and DROPPED of each flow in turn
  task automatic read_next();
    int unsigned flow;
    int unsigned counter;
    flow = flows[(next_read / 3) % flows.size()];
    case (next_read % 3)
      0: counter = HFH_CNT_UL_SENT;
      1: counter = HFH_CNT_UL_DEADLINE;
      default: counter = HFH_CNT_UL_DROPPED;
    endcase
    next_read++;
    read_logged(flow, counter);
  endtask

  task automatic read_logged(int unsigned flow, int unsigned counter);
    bit [31:0] value;
    longint unsigned access;
    read_flow_counter_at(flow, counter, value, access);
    read_flow.push_back(flow);
    read_counter.push_back(counter);
    read_cycle.push_back(access);
    read_value.push_back(value);
  endtask

  // A message due in local BF due counts DEADLINE when its first byte is taken
  // in local BF taken, one of three outcomes because the due time may fall a
  // BF after the last beat
  typedef enum {IN_TIME, MAY_BE_LATE, LATE} lateness_e;

  static function lateness_e lateness(longint taken, longint due, longint budget);
    if (taken > due + budget + 1) return LATE;
    if (taken > due + budget) return MAY_BE_LATE;
    return IN_TIME;
  endfunction

  static function string lateness_name(lateness_e value);
    case (value)
      LATE: return "late";
      MAY_BE_LATE: return "may be late";
      default: return "in time";
    endcase
  endfunction

  // DEADLINE by the scoreboard's local BFs
  virtual function void deadline_bounds(int unsigned flow, longint unsigned access,
                                        output int unsigned lo, output int unsigned hi);
    env.ul_scoreboard.deadline_range(flow, access, lo, hi);
  endfunction

  function string counter_name(int unsigned counter);
    case (counter)
      HFH_CNT_UL_SENT: return "SENT";
      HFH_CNT_UL_DEADLINE: return "DEADLINE";
      default: return "DROPPED";
    endcase
  endfunction

  function bit read_in_range(int index, output int unsigned lo, output int unsigned hi);
    case (read_counter[index])
      HFH_CNT_UL_SENT:
        env.ul_scoreboard.sent_range(read_flow[index], read_cycle[index], lo, hi);
      HFH_CNT_UL_DEADLINE: deadline_bounds(read_flow[index], read_cycle[index], lo, hi);
      default: env.ul_scoreboard.dropped_range(read_flow[index], read_cycle[index], lo, hi);
    endcase
    return read_value[index] >= lo && read_value[index] <= hi;
  endfunction

  // Ranges are known once every message has left
  virtual function void judge();
  endfunction

  // What a read out of range may have miscounted
  virtual function void explain(int index);
  endfunction

  virtual task final_checks();
    int unsigned mismatches;
    int unsigned lo;
    int unsigned hi;
    int unsigned reads[3];
    super.final_checks();
    judge();

    // One more read of every counter with the line quiet
    next_read = 0;
    repeat (3 * flows.size()) read_next();

    foreach (read_flow[i]) begin
      reads[read_counter[i] == HFH_CNT_UL_SENT ? 0 :
            read_counter[i] == HFH_CNT_UL_DEADLINE ? 1 : 2]++;
      if (read_in_range(i, lo, hi)) continue;
      mismatches++;
      if (mismatches <= 12) begin
        hfh_log::error($sformatf("flow %0d %s counter %0d in a read from cycle %0d, expected %0d to %0d",
                                 read_flow[i], counter_name(read_counter[i]), read_value[i],
                                 read_cycle[i], lo, hi));
        explain(i);
      end
    end
    if (mismatches > 12)
      hfh_log::error($sformatf("%0d counter reads out of range", mismatches));
    hfh_log::info($sformatf("%0d SENT, %0d DEADLINE and %0d DROPPED reads, %0d out of range",
                            reads[0], reads[1], reads[2], mismatches));
  endtask
endclass

// DEADLINE ACROSS A RESYNCHRONIZATION
// 64 flows of 14-byte messages on four option-3 ports, so two first bytes
// share a beat. tready is held low for a few BFs, and off-schedule pulses land
// while the backlog leaves. Counters are read back to back in every other
// drain, which slows the judgement to four messages in five cycles.
class ul_tick_resync_test extends ul_counter_read_test;
  typedef enum {
    PLACE_START,   // as tready returns
    PLACE_MIDDLE,  // when half the backlog has left
    PLACE_PAIR,    // two pulses 2 to 8 cycles apart
    PLACE_BEFORE,  // one cycle before a local BF boundary
    PLACE_AFTER,   // one cycle after one
    PLACE_END,     // as the last message of the backlog leaves
    PLACE_MIXED
  } place_e;

  place_e          place;
  int unsigned     episodes = 40;
  ul_pulse_log     pulses;
  int unsigned     pulses_in_drain;  // or at its end, when so placed
  int unsigned     pulses_sent;

  // JUDGEMENT
  longint unsigned late_beat[NUM_FLOWS][$];  // first-byte beat of each message that may count
  bit              late_sure[NUM_FLOWS][$];
  longint unsigned cut_beat[NUM_FLOWS][$];  // messages whose outcome hangs on a cut BF
  string           cut_text[NUM_FLOWS][$];
  int unsigned     across;  // messages with a pulse between due time and first-byte beat
  int unsigned     across_edge;  // of those, taken near the deadline
  int unsigned     behind;  // messages with a pulse within 162 cycles after the beat
  int unsigned     may_total;
  int unsigned     sure_total;
  int unsigned     cut_sure;  // late, and not late if the BF a pulse cut short ran on

  function new(hfh_env env, string name);
    super.new(env, name);
    expect_no_deadline = 1'b0;
    case (name)
      "ul_tick_resync_start": place = PLACE_START;
      "ul_tick_resync_middle": place = PLACE_MIDDLE;
      "ul_tick_resync_pair": place = PLACE_PAIR;
      "ul_tick_resync_before": place = PLACE_BEFORE;
      "ul_tick_resync_after": place = PLACE_AFTER;
      "ul_tick_resync_end": place = PLACE_END;
      default: place = PLACE_MIXED;
    endcase
    pulses = new(env.vif);
    env.add(pulses);
  endfunction

  // Budgets of 1 to 8 BFs put the deadlines of the backlog inside the drain
  virtual task body();
    setup_eth(1'b0, 9000);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      setup_port(port, 3);
      for (int unsigned i = 0; i < 16; i++) begin
        setup_flow(16 * port + i, port, 8, 1, 0, env.rng.range(1, 8));
        flows.push_back(16 * port + i);
      end
    end
    setup_table(NUM_PORTS'(env.rng.next()));
    env.mac_tx.line_rate = 1'b0;
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, Z_W'(env.rng.range(0, Z_COUNT - 1)), X_W'(env.rng.range(0, 255)));
    run_bfs(30);

    start_bus();
    for (int unsigned episode = 0; episode < episodes; episode++) begin
      place_e kind;
      kind = place;
      if (kind == PLACE_MIXED) kind = place_e'(env.rng.range(0, PLACE_END));
      reading = episode % 2 == 0;
      env.wait_cycles(env.rng.range(6 * BF_CYCLES, 10 * BF_CYCLES));
      stall_for(env.rng.range(2 * BF_CYCLES, 5 * BF_CYCLES));
      drain(kind);
    end
    stop_bus();
    run_bfs(20);
    stop_and_drain();
  endtask

  task automatic stall_for(longint unsigned cycles);
    env.mac_tx.hold = 1'b1;
    env.wait_cycles(cycles);
    env.mac_tx.hold = 1'b0;
  endtask

  // Messages owed and due by a cycle that have not left yet
  function int unsigned waiting(longint unsigned due_by);
    int unsigned count;
    foreach (env.ul_model.expected[f])
      foreach (env.ul_model.expected[f][i])
        if (env.ul_model.expected[f][i].fate == UL_SEND &&
            env.ul_model.expected[f][i].due_cycle <= due_by)
          count++;
    return count;
  endfunction

  task automatic wait_backlog(longint unsigned due_by, int unsigned left);
    longint unsigned limit;
    limit = env.cycle + 400 * BF_CYCLES;
    while (waiting(due_by) > left) begin
      if (env.cycle > limit) begin
        hfh_log::error($sformatf("%0d messages due by cycle %0d still waiting", waiting(due_by),
                                 due_by));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task automatic drain(place_e kind);
    longint unsigned resumed;
    int unsigned backlog;
    int unsigned left;
    #2;
    resumed = env.cycle;
    backlog = waiting(resumed);
    left = backlog * env.rng.range(20, 80) / 100;
    case (kind)
      PLACE_START: pulse_after(env.rng.range(1, 4), resumed);
      PLACE_MIDDLE: begin
        wait_backlog(resumed, backlog / 2);
        pulse_after(1, resumed);
      end
      PLACE_PAIR: begin
        wait_backlog(resumed, left);
        pulse_after(1, resumed);
        pulse_after(env.rng.range(2, 8), resumed);
      end
      PLACE_BEFORE, PLACE_AFTER: begin
        longint unsigned boundary;
        wait_backlog(resumed, left);
        #2;
        boundary = pulses.next_boundary(env.cycle + 2);
        pulse_after(boundary - 1 - env.cycle + (kind == PLACE_AFTER ? 2 : 0), resumed);
      end
      default: begin
        wait_backlog(resumed, 0);
        pulse_after(1, resumed, 1'b1);
      end
    endcase
    wait_backlog(resumed, 0);
  endtask

  // Pulse a number of cycles on. The environment counts a cycle at the
  // falling edge, so the count is read 2 ps after it.
  task automatic pulse_after(longint unsigned delay, longint unsigned resumed, bit at_end = 1'b0);
    bit [RFN_W-1:0] rfn;
    longint unsigned target;
    #2;
    target = env.cycle + delay;
    while (env.cycle + 1 < target) begin
      @(negedge env.vif.clk);
      #2;
    end
    rfn = RFN_W'(env.rng.next());
    hfh_log::info($sformatf("pulse in cycle %0d, cycle %0d of local BF %0d, %0d messages waiting",
                            target, (target - pulses.pulse[$]) % BF_CYCLES,
                            pulses.local_bf(target), waiting(resumed)));
    if (waiting(resumed) != 0 || at_end) pulses_in_drain++;
    env.timing.pulse_now(rfn);
    @(negedge env.vif.clk);
    #2;
    pulses_sent++;
    if (pulses.pulse.size() == 0 || pulses.pulse[$] != target)
      hfh_log::error($sformatf("pulse meant for cycle %0d came in cycle %0d", target,
                               pulses.pulse.size() != 0 ? pulses.pulse[$] : 0));
  endtask

  // Local BFs are numbered across the pulses, so the deadline lies BUDGET BFs
  // after the due BF even when a pulse cut one of them short. +RESYNC_SHOW=<flow>
  // lists the flow's messages.
  virtual function void judge();
    int show;
    if (!$value$plusargs("RESYNC_SHOW=%d", show)) show = -1;
    foreach (env.ul_scoreboard.sent_log[i]) begin
      hfh_ul_message message;
      longint unsigned beat;
      longint budget;
      lateness_e outcome;
      lateness_e merged;
      string text;
      message = env.ul_scoreboard.sent_log[i];
      beat = env.ul_scoreboard.sent_header[i];
      budget = longint'(env.cfg.ul_flow[message.flow].budget);
      outcome = lateness(pulses.local_bf(beat), pulses.local_bf(message.due_cycle), budget);
      merged = lateness(pulses.merged_bf(beat), pulses.merged_bf(message.due_cycle), budget);
      text = $sformatf("%s: last beat %0d (local BF %0d), first byte taken %0d (local BF %0d), budget %0d, %0d pulses between, %s",
                       message.describe(), message.due_cycle,
                       pulses.local_bf(message.due_cycle), beat, pulses.local_bf(beat), budget,
                       pulses.pulses_in(message.due_cycle, beat), lateness_name(outcome));

      // Coverage of the pulses
      if (pulses.pulses_in(message.due_cycle, beat) != 0) begin
        across++;
        if (lateness(pulses.local_bf(beat), pulses.local_bf(message.due_cycle), budget - 1) !=
            lateness(pulses.local_bf(beat), pulses.local_bf(message.due_cycle), budget + 1))
          across_edge++;
      end
      if (pulses.pulses_in(beat, beat + 162) != 0) behind++;
      if (merged != outcome) begin
        cut_beat[message.flow].push_back(beat);
        cut_text[message.flow].push_back({text, ", ", lateness_name(merged),
                                          " without the cut BF"});
        if (outcome == LATE) cut_sure++;
      end
      if (show == int'(message.flow)) hfh_log::info(text);

      if (outcome == IN_TIME) continue;
      late_beat[message.flow].push_back(beat);
      late_sure[message.flow].push_back(outcome == LATE);
      may_total++;
      if (outcome == LATE) sure_total++;
    end
  endfunction

  // Messages read before whose outcome hangs on the BF that a pulse cut short
  virtual function void explain(int index);
    if (read_counter[index] != HFH_CNT_UL_DEADLINE) return;
    foreach (cut_beat[read_flow[index]][i])
      if (env.ul_scoreboard.beat_may_count(cut_beat[read_flow[index]][i], read_cycle[index]))
        hfh_log::info({"  ", cut_text[read_flow[index]][i]});
  endfunction

  virtual function void deadline_bounds(int unsigned flow, longint unsigned access,
                                        output int unsigned lo, output int unsigned hi);
    lo = 0;
    hi = 0;
    foreach (late_beat[flow][i]) begin
      if (env.ul_scoreboard.beat_may_count(late_beat[flow][i], access)) hi++;
      if (late_sure[flow][i] && env.ul_scoreboard.beat_must_count(late_beat[flow][i], access))
        lo++;
    end
  endfunction

  virtual task final_checks();
    bit [31:0] value;
    super.final_checks();
    env.regs.read_global_counter(HFH_GCNT_TIMING_RESYNC, value);
    if (value != env.timing.resyncs || env.timing.resyncs != pulses_sent)
      hfh_log::error($sformatf("TIMING_RESYNC counter %0d, %0d resynchronizations, %0d pulses sent",
                               value, env.timing.resyncs, pulses_sent));
    hfh_log::info($sformatf("%0d pulses, %0d inside a drain, %0d messages taken across a pulse (%0d near the deadline), %0d judged after a pulse, %0d may and %0d must count DEADLINE, %0d of them only with a BF that a pulse cut short",
                            pulses_sent, pulses_in_drain, across, across_edge, behind, may_total,
                            sure_total, cut_sure));
    if (pulses_in_drain < pulses_sent * 3 / 4)
      hfh_log::error($sformatf("only %0d of %0d pulses came while a backlog was waiting",
                               pulses_in_drain, pulses_sent));
    if (across_edge < 20)
      hfh_log::error($sformatf("only %0d messages taken across a pulse near their deadline",
                               across_edge));
  endtask
endclass

// ETHERNET REGISTER WRITES DURING FRAMES
// VLAN_ENABLE toggles every 30 to 600 cycles while frames are built and while
// tready is held low. In ul_eth_write_size one write in four sets
// MAX_DATA_FIELD instead.
// Budgets of 0 to 2 BFs keep many messages near their deadline, and the tag
// moves every other 14-byte message of a frame into the next beat.
class ul_eth_write_test extends ul_counter_read_test;
  int unsigned     bfs = 1500;
  bit              size_changes;
  longint unsigned next_write;
  int unsigned     vlan_writes;
  int unsigned     size_writes;
  bit              stalling;
  bit              stall_busy;
  ul_message_log   messages;
  bit              verbose = $test$plusargs("UL_VERBOSE");

  function new(hfh_env env, string name);
    ul_offer_log offers;
    super.new(env, name);
    expect_no_deadline = 1'b0;
    size_changes = name == "ul_eth_write_size";
    offers = new(env.vif, env.mac_tx, env.ul_scoreboard);
    env.components.push_front(offers);
    messages = new();
    env.mac_tx.add_listener(messages);
  endfunction

  // The flow's messages taken from 270 cycles before the read to 200 after
  virtual function void explain(int index);
    messages.show(read_flow[index], read_cycle[index] > 270 ? read_cycle[index] - 270 : 0,
                  read_cycle[index] + 200);
  endfunction

  virtual task body();
    setup_eth(env.rng.chance(50), 1500);
    setup_port(0, 3);
    setup_port(1, 3);
    setup_port(2, 5);
    setup_port(3, 3);
    for (int unsigned i = 0; i < 16; i++) begin
      setup_flow(i, 0, 8, 1, 0, env.rng.range(0, 2));
      setup_flow(16 + i, 1, 8, 1, 0, env.rng.range(0, 2));
      setup_flow(32 + i, 2, 12, 2, 1, env.rng.range(0, 2));
      setup_flow(48 + i, 3, 15, 1, 0, env.rng.range(0, 2));
    end
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) flows.push_back(flow);
    setup_table(NUM_PORTS'(env.rng.next()));
    env.ul_scoreboard.eth_track();
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      start_port(port, Z_W'(env.rng.range(0, Z_COUNT - 1)), X_W'(env.rng.range(0, 255)));
    run_bfs(30);

    next_write = env.cycle;
    reading = 1'b1;
    start_bus();
    start_stalls();
    run_bfs(bfs);
    stop_stalls();
    stop_bus();
    run_bfs(10);
    stop_and_drain();
  endtask

  // tready low for 40 to 300 cycles every 5 to 15 BFs
  task automatic start_stalls();
    stalling = 1'b1;
    stall_busy = 1'b1;
    fork
      begin
        while (stalling) begin
          env.wait_cycles(env.rng.range(5 * BF_CYCLES, 15 * BF_CYCLES));
          env.mac_tx.hold = 1'b1;
          if (verbose) hfh_log::info("tready held low");
          env.wait_cycles(env.rng.range(40, 300));
          env.mac_tx.hold = 1'b0;
          if (verbose) hfh_log::info("tready released");
        end
        stall_busy = 1'b0;
      end
    join_none
  endtask

  task automatic stop_stalls();
    stalling = 1'b0;
    while (stall_busy) env.wait_cycles(1);
  endtask

  // The scoreboard learns of a write before it takes effect, at the end of
  // its first access cycle
  virtual task bus_step();
    longint unsigned access;
    if (!bus_on || env.cycle < next_write) return;
    next_write = env.cycle + env.rng.range(30, 600);
    #1;
    access = env.cycle + 2;
    if (size_changes && env.rng.chance(25)) begin
      int unsigned sizes[4] = '{100, 300, 1500, 9000};
      env.cfg.eth.max_data_field = FRAME_LEN_W'(sizes[env.rng.range(0, 3)]);
      if (verbose) hfh_log::info($sformatf("MAX_DATA_FIELD %0d from the end of cycle %0d",
                                           env.cfg.eth.max_data_field, access));
      env.ul_scoreboard.eth_written(access);
      env.regs.write(HFH_MAX_DATA_FIELD, 32'(env.cfg.eth.max_data_field));
      size_writes++;
    end else begin
      env.cfg.eth.vlan_enable = !env.cfg.eth.vlan_enable;
      env.cfg.eth.vlan_tci = {env.cfg.eth.vlan_tci[15:12], 12'(env.rng.range(1, 4094))};
      if (verbose) hfh_log::info($sformatf("VLAN_ENABLE %0d from the end of cycle %0d",
                                           env.cfg.eth.vlan_enable, access));
      env.ul_scoreboard.eth_written(access);
      env.regs.write(HFH_VLAN, (32'(env.cfg.eth.vlan_tci) << HFH_VLAN_TCI_SHIFT) |
                               (32'(env.cfg.eth.vlan_enable) << HFH_VLAN_ENABLE_SHIFT) |
                               (32'(env.cfg.eth.rx_vlan_check) << HFH_VLAN_RX_CHECK_SHIFT));
      vlan_writes++;
    end
    if (env.cycle != access + 1)
      hfh_log::error($sformatf("Ethernet write from cycle %0d returned in cycle %0d", access,
                               env.cycle));
  endtask

  function lateness_e outcome_at(hfh_ul_message message, longint unsigned beat);
    return lateness(env.ul_scoreboard.local_bf(beat), env.ul_scoreboard.local_bf(message.due_cycle),
                    longint'(env.cfg.ul_flow[message.flow].budget));
  endfunction

  virtual task final_checks();
    int unsigned sensitive;
    int unsigned shifted;
    super.final_checks();

    // Messages whose DEADLINE outcome changes with a beat either side
    foreach (env.ul_scoreboard.sent_log[i]) begin
      hfh_ul_message message;
      lateness_e outcome;
      message = env.ul_scoreboard.sent_log[i];
      if (i >= messages.flow.size() || messages.flow[i] != message.flow) begin
        hfh_log::error($sformatf("message log out of step at message %0d", i));
        break;
      end
      outcome = outcome_at(message, env.ul_scoreboard.sent_header[i]);
      if ((messages.beat_before[i] != 0 && outcome_at(message, messages.beat_before[i]) != outcome) ||
          (messages.beat_after[i] != 0 && outcome_at(message, messages.beat_after[i]) != outcome)) begin
        sensitive++;
        if ((messages.position[i] + (messages.has_tag[i] ? 0 : 4)) % AXIS_BYTES < 4) shifted++;
      end
    end
    hfh_log::info($sformatf("%0d VLAN and %0d MAX_DATA_FIELD writes, %0d frames changed setting, %0d could carry more than one, %0d messages whose DEADLINE outcome changes a beat either way, %0d of them in the beat that the tag decides",
                            vlan_writes, size_writes, env.ul_scoreboard.eth_changes,
                            env.ul_scoreboard.eth_open, sensitive, shifted));
    if (env.ul_scoreboard.eth_changes < vlan_writes / 2)
      hfh_log::error($sformatf("only %0d frames changed setting after %0d VLAN writes",
                               env.ul_scoreboard.eth_changes, vlan_writes));
  endtask
endclass
