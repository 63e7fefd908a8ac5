// RECEIVE RATE WITH SAMPLE CHECKS
// Frames go through the 50 Gb/s MAC line model, whose bytes arrive whether
// or not the block takes them, and the downlink model judges each frame once
// its last beat is taken. Every accepted sample is compared at the CPRI side.
class dl_wire_frame extends hfh_wire_frame;
  dl_frame frame;
endclass

class dl_rx_line extends hfh_mac_rx_wire;
  dl_model model;

  function new(virtual hfh_top_if vif, dl_model model);
    super.new(vif);
    this.model = model;
  endfunction

  function void push_frame(dl_frame frame, longint due_cycle);
    dl_wire_frame carrier;
    frame.build();
    frame.due_cycle = due_cycle;
    carrier = new();
    carrier.frame = frame;
    carrier.bytes = frame.bytes;
    carrier.due_cycle = due_cycle;
    push(carrier);
  endfunction

  // Room for a frame that keeps the line busy without a gap
  function bit wants_frame();
    return pending.size() == 0 && wire_end - wire_position < 8 * longint'(credit_per_cycle);
  endfunction

  // Behind a backlog any frame can wait in the ingress FIFO, so the model
  // gets its wide commit bound for all of them.
  virtual function void frame_taken(hfh_wire_frame frame, longint last_cycle);
    dl_wire_frame carrier;
    if (!$cast(carrier, frame)) return;
    carrier.frame.first_cycle = frame.first_cycle;
    carrier.frame.last_cycle = last_cycle;
    carrier.frame.queued = 1'b1;
    model.frame_done(carrier.frame);
  endfunction
endclass

typedef enum {
  DL_RATE_ONE_MESSAGE,     // one 14-byte message per 60-byte frame, 20 flows
  DL_RATE_THREE_MESSAGES,  // three messages per 60-byte frame, 60 flows
  DL_RATE_SIXTEEN_FLOWS,   // 16 flows of 180-bit containers, 16 frames per BF
  DL_RATE_THREE_BY_BLOCK,  // as three messages, flows on ports by f / 16
  DL_RATE_RANDOM_GROUPS    // drawn flows at their nominal rates, random frame groups
} dl_rx_rate_case_e;

class dl_rx_rate_test extends dl_base_test;
  dl_rx_rate_case_e rate_case;
  dl_rx_line line;
  int frames = 10_000;  // back-to-back cases
  int rate_bfs = 2_000;  // nominal rate case
  int lead_bfs = 40;  // first target BF ahead of the port's BF
  int backlog_limit = 4096;
  int growth_bytes = 84;  // one minimum frame on the wire
  int cut_backlog = 65_536;  // traffic stops here, the outcome being known
  int flows_used = NUM_FLOWS;  // fewer flows check the test against a slower parser
  int flow_list[$];
  int flow_seq[NUM_FLOWS];
  longint run_start;
  longint run_end;
  bit cut_short;

  function new(hfh_env env, string name, dl_rx_rate_case_e rate_case);
    super.new(env, name);
    this.rate_case = rate_case;
    check_capture = 1'b0;
    void'($value$plusargs("RX_FRAMES=%d", frames));
    void'($value$plusargs("RX_BFS=%d", rate_bfs));
    void'($value$plusargs("RX_CUT=%d", cut_backlog));
    void'($value$plusargs("RX_FLOWS=%d", flows_used));
    line = new(env.vif, dl.model);
    line.curve_cycles = 50;
    foreach (env.components[i])
      if (env.components[i] == dl.driver) begin
        env.components.delete(i);
        break;
      end
    env.add(line);
  endfunction

  // SETUP
  task automatic configure_flows();
    int options[3] = '{1, 2, 5};
    int per_port[3] = '{5, 15, 4};
    int width;
    int samples;
    int kind;
    kind = int'(rate_case);
    if (rate_case == DL_RATE_THREE_BY_BLOCK) begin
      configure_by_block();
      return;
    end
    width = (rate_case == DL_RATE_SIXTEEN_FLOWS) ? 15 : 8;
    samples = (rate_case == DL_RATE_SIXTEEN_FLOWS) ? 6 : 1;
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, options[kind], 29 * p);
    for (int i = 0; i < per_port[kind]; i++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        int flow = flow_list.size();
        if (flow >= flows_used) break;
        set_flow(flow, p, width, samples, 0, 0, 16);
        add_entry(p, flow);
        flow_list.push_back(flow);
      end
  endtask

  // Sixty flows on four option-3 ports, flow f on port f / 16
  task automatic configure_by_block();
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, 3, 29 * p);
    for (int flow = 0; flow < 60 && flow < flows_used; flow++) begin
      set_flow(flow, flow / 16, 8, 1, 0, 0, 16);
      add_entry(flow / 16, flow);
      flow_list.push_back(flow);
    end
  endtask

  function dl_message next_message(int flow, longint abs_bf);
    dl_message message;
    message = dl.model.new_message(flow, abs_bf, flow_seq[flow]);
    flow_seq[flow] = (flow_seq[flow] + 1) & 'hffff;
    return message;
  endfunction

  function longint now();
    return longint'(env.cycle);
  endfunction

  function bit over_cut();
    if (line.backlog <= cut_backlog) return 1'b0;
    cut_short = 1'b1;
    return 1'b1;
  endfunction

  // TRAFFIC
  // Minimum frames back to back, flows in turn, so that each flow's messages
  // follow its BFs. Twenty frames take 89.8 cycles on the line against 87 for
  // a BF, so the lead shrinks by about one BF every 30 BFs.
  task automatic back_to_back(int per_frame);
    longint base[NUM_PORTS];
    int index = 0;
    foreach (base[p]) base[p] = port_bf(p) + lead_bfs;
    run_start = now();
    for (int i = 0; i < frames && !over_cut(); i++) begin
      dl_frame frame = dl.model.new_frame();
      while (!line.wants_frame()) env.wait_cycles(1);
      repeat (per_frame) begin
        int flow = flow_list[index % flow_list.size()];
        longint group = index / flow_list.size();
        frame.add(next_message(flow, base[env.cfg.dl_flow[flow].port] + group));
        index++;
      end
      line.push_frame(frame, now());
    end
  endtask

  // Every flow's message for the BF lead_bfs ahead, once per BF of port 0,
  // in random order and one per frame
  task automatic nominal_rate();
    longint bf;
    run_start = now();
    bf = port_bf(0);
    for (int i = 0; i < rate_bfs && !over_cut(); i++) begin
      int order[$] = flow_list;
      while (port_bf(0) == bf) env.wait_cycles(1);
      bf = port_bf(0);
      order.shuffle();
      foreach (order[j]) begin
        dl_frame frame = dl.model.new_frame();
        int port = int'(env.cfg.dl_flow[order[j]].port);
        frame.add(next_message(order[j], port_bf(port) + lead_bfs));
        line.push_frame(frame, now());
      end
    end
  endtask

  virtual task body();
    configure_flows();
    start();
    case (rate_case)
      DL_RATE_ONE_MESSAGE: back_to_back(1);
      DL_RATE_THREE_MESSAGES, DL_RATE_THREE_BY_BLOCK: back_to_back(3);
      default: nominal_rate();
    endcase
    while (line.pending.size() != 0) env.wait_cycles(1);
    run_end = line.wire_end_cycle();
    while (!line.idle()) env.wait_cycles(1);
    dl.drain();
  endtask

  // CHECKS
  virtual task final_checks();
    longint middle;
    longint first_half;
    longint second_half;
    string curve;
    int not_accepted;

    // Backlog and its curve in tenths of the run
    middle = (run_start + run_end) / 2;
    first_half = line.backlog_between(run_start, middle);
    second_half = line.backlog_between(middle, now() + 1);
    curve = "";
    for (int i = 0; i < 10; i++) begin
      longint from = run_start + (run_end - run_start) * i / 10;
      longint to = run_start + (run_end - run_start) * (i + 1) / 10;
      curve = {curve, $sformatf(" %0d", line.backlog_between(from, to))};
    end
    $display("RX_BACKLOG %s %0d", name, line.backlog_max);
    hfh_log::metric($sformatf("%s_backlog", name), $sformatf("%0d", line.backlog_max));
    hfh_log::info($sformatf("%0d frames on the line in cycles %0d to %0d, backlog by tenths of the run:%s",
                            line.frames_taken, run_start, run_end, curve));
    hfh_log::info($sformatf("largest backlog %0d bytes in cycle %0d, %0d in the first half, %0d in the second",
                            line.backlog_max, line.backlog_max_cycle, first_half, second_half));
    if (cut_short)
      hfh_log::error($sformatf("traffic stopped after %0d frames at a backlog over %0d bytes",
                               line.frames_taken, cut_backlog));
    if (line.backlog_max > backlog_limit)
      hfh_log::error($sformatf("receive backlog of %0d bytes over the %0d-byte limit",
                               line.backlog_max, backlog_limit));
    if (second_half > first_half + growth_bytes)
      hfh_log::error($sformatf("receive backlog grows: %0d bytes in the second half of the run, %0d in the first",
                               second_half, first_half));

    // Every message is legal and must be accepted
    foreach (dl.model.messages[i]) begin
      if (dl.model.messages[i].mask != (dl_mask_t'(1) << DL_ACCEPTED)) begin
        not_accepted++;
        if (not_accepted == 1)
          dl.model.error($sformatf("%s not accepted: %s", dl.model.messages[i].describe(),
                                   dl_outcome_names(dl.model.messages[i].mask)));
      end
    end
    if (not_accepted > 0)
      dl.model.error($sformatf("%0d of %0d messages not accepted", not_accepted,
                               dl.model.messages.size()));
    super.final_checks();
  endtask
endclass

// RANDOM CONFIGURATION AND GROUPING
// Each seed draws its ports, flows and flow map, and sends every flow's
// messages when they fall due at the flow's nominal rate, grouped at random.
class dl_rx_rate_random_test extends dl_rx_rate_test;
  hfh_rng draw;
  int group_bfs = 4_000;  // run length in local BFs
  int wire_percent = 90;  // line share of the load in frames of two at most
  int large_percent = 10;  // frames of 5 to 24 messages
  int units;
  longint middle_backlog = -1;

  function new(hfh_env env, string name);
    super.new(env, name, DL_RATE_RANDOM_GROUPS);
    draw = new(env.seed, 311);
    void'($value$plusargs("RX_BFS=%d", group_bfs));

    // Rings of 24 BFs can end past page 136 at 96 units, because each port
    // rounds up to whole pages, and the port enable is then refused. The
    // uplink carries nothing here, so the smallest legal rings are used.
    ring_least = 20;
  endfunction

  // Wire bytes of a message in a frame of two, half the header, preamble, FCS
  // and gap included. The random grouping averages over three messages per
  // frame, so the line holds this load with room to spare.
  static function int paired_bytes(int data_bytes);
    int field = ((12 + data_bytes + 3) / 4) * 4;
    if (field < MIN_DATA_FIELD / 2) field = MIN_DATA_FIELD / 2;
    return (14 + 24) / 2 + field;
  endfunction

  // SETUP
  task automatic draw_configuration();
    int codes[11] = '{1, 2, 3, 4, 5, 6, 7, 11, 8, 9, 10};
    int ids[$];
    int capacity[NUM_PORTS];
    int port_flows[NUM_PORTS][$];
    int target;
    bit short_only;  // short messages only, the hardest case for the parser
    longint wire_limit;
    longint wire_load = 0;  // thousandths of a byte per BF
    set_eth();

    // Ports within the 96-unit budget
    units = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int choices[$];
      int code;
      foreach (codes[i])
        if (units + int'(option_mult(OPTION_W'(codes[i]))) + (NUM_PORTS - 1 - p) <= 96)
          choices.push_back(codes[i]);
      code = choices[draw.range(0, choices.size() - 1)];
      units += int'(option_mult(OPTION_W'(code)));
      set_port(p, code, 29 * p + int'(draw.range(0, 86)));
      capacity[p] = 120 * int'(option_mult(OPTION_W'(code)));
    end

    // Flow IDs in random order, each on a random port
    for (int f = 0; f < NUM_FLOWS; f++) ids.push_back(f);
    for (int i = ids.size() - 1; i > 0; i--) begin
      int j = int'(draw.range(0, i));
      int keep = ids[i];
      ids[i] = ids[j];
      ids[j] = keep;
    end
    short_only = draw.chance(50);
    target = int'(draw.range(24, NUM_FLOWS));
    if (target > flows_used) target = flows_used;
    wire_limit = longint'(wire_percent) * DL_BF_CYCLES * 18_708 / 100;
    for (int attempt = 0; attempt < 2000 && flow_list.size() < target; attempt++) begin
      int port = int'(draw.range(0, NUM_PORTS - 1));
      int width = int'(draw.range(8, 20));
      int n_log2 = int'(draw.range(0, short_only ? 1 : 4));
      int n = 1 << n_log2;
      int most = capacity[port] / (2 * width);
      int samples;
      int data_bytes;
      int slot_bytes;
      int map_entries;
      longint load;
      if (most < 1) continue;
      if (most > (short_only ? 2 : 12)) most = short_only ? 2 : 12;
      samples = int'(draw.range(1, most));
      data_bytes = (2 * width * samples * n + 7) / 8;
      slot_bytes = (data_bytes > 4 * n) ? data_bytes : 4 * n;
      map_entries = ((256 / n) * slot_bytes + 255) / 256;
      load = 1000 * longint'(paired_bytes(data_bytes)) / n;
      if (12 + data_bytes > 1500 || wire_load + load > wire_limit) continue;
      if (next_map + map_entries > MAP_ENTRIES) continue;
      set_flow(ids[flow_list.size()], port, width, samples, n_log2, 0, 16);
      port_flows[port].push_back(ids[flow_list.size()]);
      flow_list.push_back(ids[flow_list.size()]);
      capacity[port] -= 2 * width * samples;
      wire_load += load;
    end

    // Packed or flexible placement per port
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_flows[p].size() == 0) continue;
      if (draw.chance(50)) place_flexible(p, port_flows[p]);
      else foreach (port_flows[p][i]) add_entry(p, port_flows[p][i]);
    end

    foreach (env.cfg.port[p])
      hfh_log::info($sformatf("port %0d option %0d, %0d flows", p, env.cfg.port[p].option,
                              port_flows[p].size()));
    foreach (flow_list[i]) begin
      hfh_dl_flow_cfg_t flow = env.cfg.dl_flow[flow_list[i]];
      hfh_log::info($sformatf("flow %0d on port %0d: w %0d k %0d N %0d", flow_list[i], flow.port,
                              flow.width, flow.samples, 1 << flow.n_log2));
    end
    hfh_log::info($sformatf("%0d flows on %0d units, %0d bytes per BF on the line in frames of two",
                            flow_list.size(), units, wire_load / 1000));
    if (short_only) hfh_log::info("short messages only");
  endtask

  // TRAFFIC
  // At each local BF, the messages that fall lead_bfs ahead of their ports
  // go in random order into frames of a random size.
  task automatic random_groups();
    longint next_bf[NUM_FLOWS];
    longint bf;
    foreach (flow_list[i]) begin
      int f = flow_list[i];
      int n = 1 << env.cfg.dl_flow[f].n_log2;
      longint first = port_bf(int'(env.cfg.dl_flow[f].port)) + lead_bfs;
      next_bf[f] = first - (first % n) + n;
    end
    run_start = now();
    bf = dl.time_base.local_bf(now());
    for (int i = 0; i < group_bfs && !over_cut(); i++) begin
      dl_message due[$];
      while (dl.time_base.local_bf(now()) == bf) env.wait_cycles(1);
      bf = dl.time_base.local_bf(now());

      foreach (flow_list[j]) begin
        int f = flow_list[j];
        int n = 1 << env.cfg.dl_flow[f].n_log2;
        longint horizon = port_bf(int'(env.cfg.dl_flow[f].port)) + lead_bfs;
        while (next_bf[f] <= horizon) begin
          due.push_back(next_message(f, next_bf[f]));
          next_bf[f] += n;
        end
      end
      for (int j = due.size() - 1; j > 0; j--) begin
        int k = int'(draw.range(0, j));
        dl_message keep = due[j];
        due[j] = due[k];
        due[k] = keep;
      end

      while (due.size() != 0) begin
        dl_frame frame = dl.model.new_frame();
        int size = draw.chance(large_percent) ? int'(draw.range(5, 24)) : int'(draw.range(1, 4));
        int field = 0;
        while (due.size() != 0 && frame.messages.size() < size &&
               field + ((due[0].wire_bytes() + 3) / 4) * 4 <= 1500) begin
          field += ((due[0].wire_bytes() + 3) / 4) * 4;
          frame.add(due.pop_front());
        end
        line.push_frame(frame, now());
      end

      if (i == group_bfs / 2) begin
        middle_backlog = line.backlog_max;
        hfh_log::info($sformatf("largest backlog %0d bytes at the middle of the run", middle_backlog));
        if (middle_backlog > backlog_limit)
          hfh_log::error($sformatf("receive backlog of %0d bytes over the %0d-byte limit by the middle of the run",
                                   middle_backlog, backlog_limit));
      end
    end
  endtask

  virtual task body();
    env.cycle_limit = longint'(group_bfs + 400) * DL_BF_CYCLES + 200_000;
    draw_configuration();
    start();
    random_groups();
    while (line.pending.size() != 0) env.wait_cycles(1);
    run_end = line.wire_end_cycle();
    while (!line.idle()) env.wait_cycles(1);
    dl.drain();
  endtask

  virtual task final_checks();
    if (middle_backlog < 0) hfh_log::error("the run stopped before its middle");
    super.final_checks();
  endtask
endclass
