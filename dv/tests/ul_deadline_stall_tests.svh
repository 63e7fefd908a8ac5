// Deadline and drop counts across long and repeated MAC stalls
class ul_deadline_stall_test extends ul_base_test;
  typedef enum {
    STALL_LONG,    // two option-2 ports, tready low for 80 BFs
    STALL_BURSTS,  // four option-3 ports, low 2 to 4 BFs and high 4 to 10, over and over
    STALL_SHORT,   // the same ports, low 60 to 140 cycles at a time
    STALL_SLOW,    // the same ports, a beat taken in 15% of cycles
    STALL_TIGHT    // bursts with budgets of 2 to 6 BFs
  } stall_kind_e;

  stall_kind_e kind;
  int unsigned ports;
  int unsigned flows_per_port;
  int unsigned ring_max;

  // Counter reads during the run, checked once every message's fate is known
  int unsigned     read_flow[$];
  bit              read_drops[$];  // DROPPED, else DEADLINE
  longint unsigned read_cycle[$];  // first access cycle
  int unsigned     read_value[$];

  function new(hfh_env env, string name);
    super.new(env, name);
    expect_no_deadline = 1'b0;
    expect_overrun = 1'b1;
    if (name == "ul_deadline_stall_long") kind = STALL_LONG;
    else if (name == "ul_deadline_stall_short") kind = STALL_SHORT;
    else if (name == "ul_deadline_stall_slow") kind = STALL_SLOW;
    else if (name == "ul_deadline_stall_tight") kind = STALL_TIGHT;
    else kind = STALL_BURSTS;
    ports = (kind == STALL_LONG) ? 2 : 4;
    flows_per_port = (kind == STALL_LONG) ? 14 : 16;
  endfunction

  // 14-byte messages: w 8, k 1, N 1
  virtual task body();
    longint unsigned relax_back;
    setup_eth(1'b0, (kind == STALL_LONG) ? 1500 : 9000);
    for (int unsigned port = 0; port < ports; port++) begin
      setup_port(port, (kind == STALL_LONG) ? 2 : 3);
      if (env.cfg.port[port].ul_ring_bfs > ring_max) ring_max = env.cfg.port[port].ul_ring_bfs;
      for (int unsigned i = 0; i < flows_per_port; i++) begin
        int unsigned budget;
        case (kind)
          STALL_LONG: budget = 4;
          STALL_TIGHT: budget = env.rng.range(2, 6);
          default: budget = 255;
        endcase
        setup_flow(16 * port + i, port, 8, 1, 0, budget);
      end
    end
    setup_table(NUM_PORTS'(env.rng.next()));

    // Between stalls the MAC takes a beat in every cycle, so the backlog
    // leaves as fast as the packetizer sends it
    if (kind != STALL_LONG) env.mac_tx.line_rate = 1'b0;

    // Every message that meets a stall may be dropped, and each drop counts
    env.ul_model.relax_counted = 1'b1;
    start_timing();
    for (int unsigned port = 0; port < ports; port++)
      start_port(port, Z_W'(env.rng.range(0, Z_COUNT - 1)), X_W'(env.rng.range(0, 255)));
    run_bfs(30);
    read_counters();
    relax_back = longint'(ring_max + 18) * BF_CYCLES;
    env.ul_model.relax(env.cycle > relax_back ? env.cycle - relax_back : 0,
                       64'h7fff_ffff_ffff_ffff);

    start_reader();
    case (kind)
      STALL_LONG: begin
        stall_for(80 * BF_CYCLES);
        run_bfs(60);
      end
      STALL_SHORT: begin
        repeat (60) begin
          stall_for(env.rng.range(60, 140));
          env.wait_cycles(env.rng.range(BF_CYCLES, 4 * BF_CYCLES));
        end
      end
      STALL_SLOW: begin
        env.mac_tx.mode = READY_RANDOM;
        env.mac_tx.stall_percent = 85;
        run_bfs(60);
        env.mac_tx.mode = READY_ALWAYS;
        run_bfs(40);
      end
      default: begin
        repeat (16) begin
          stall_for(env.rng.range(2 * BF_CYCLES, 4 * BF_CYCLES));
          env.wait_cycles(env.rng.range(4 * BF_CYCLES, 10 * BF_CYCLES));
        end
      end
    endcase
    stop_reader();
    env.ul_model.relax_to = env.cycle + longint'(ring_max + 20) * BF_CYCLES;
    read_counters();
    run_bfs(20);
    stop_and_drain();
  endtask

  task automatic stall_for(longint unsigned cycles);
    hfh_log::info($sformatf("tready low from cycle %0d to %0d", env.cycle + 1, env.cycle + cycles));
    env.mac_tx.hold = 1'b1;
    env.wait_cycles(cycles);
    env.mac_tx.hold = 1'b0;
  endtask

  // Counter reads back to back while the MAC stalls
  bit reading;
  bit reader_busy;

  task automatic start_reader();
    reading = 1'b1;
    reader_busy = 1'b1;
    fork
      begin
        while (reading) read_counters();
        reader_busy = 1'b0;
      end
    join_none
  endtask

  task automatic stop_reader();
    reading = 1'b0;
    while (reader_busy) env.wait_cycles(1);
  endtask

  // DEADLINE and DROPPED of every flow in use
  task automatic read_counters();
    for (int unsigned port = 0; port < ports; port++)
      for (int unsigned i = 0; i < flows_per_port; i++) begin
        int unsigned flow;
        bit [31:0] value;
        flow = 16 * port + i;
        for (int unsigned drops = 0; drops < 2; drops++) begin
          longint unsigned access;
          read_flow_counter_at(flow, drops ? HFH_CNT_UL_DROPPED : HFH_CNT_UL_DEADLINE, value,
                               access);
          read_flow.push_back(flow);
          read_drops.push_back(drops[0]);
          read_cycle.push_back(access);
          read_value.push_back(value);
        end
      end
  endtask

  // Messages sent in time that the counter may have taken for late, those the
  // flow's previous DEADLINE read need not have seen
  function void show_edge(int unsigned flow, longint unsigned read_at);
    longint unsigned from;
    from = 0;
    foreach (read_flow[i])
      if (read_flow[i] == flow && !read_drops[i] && read_cycle[i] < read_at) from = read_cycle[i];
    foreach (env.ul_scoreboard.edge_beat[flow][i])
      if (!env.ul_scoreboard.beat_must_count(env.ul_scoreboard.edge_beat[flow][i], from) &&
          env.ul_scoreboard.beat_may_count(env.ul_scoreboard.edge_beat[flow][i], read_at))
        hfh_log::info({"sent in time at the edge: ", env.ul_scoreboard.edge_text[flow][i]});
  endfunction

  function bit read_in_range(int index, output int unsigned lo, output int unsigned hi);
    if (read_drops[index])
      env.ul_scoreboard.dropped_range(read_flow[index], read_cycle[index], lo, hi);
    else env.ul_scoreboard.deadline_range(read_flow[index], read_cycle[index], lo, hi);
    return read_value[index] >= lo && read_value[index] <= hi;
  endfunction

  // A read out of range, with the messages it may have miscounted
  function void report_read(int index, int unsigned lo, int unsigned hi);
    hfh_log::error($sformatf("flow %0d %s counter %0d in a read from cycle %0d, expected %0d to %0d",
                             read_flow[index], read_drops[index] ? "DROPPED" : "DEADLINE",
                             read_value[index], read_cycle[index], lo, hi));
    if (!read_drops[index] && read_value[index] > hi)
      show_edge(read_flow[index], read_cycle[index]);
  endfunction

  // The reads at the end first, then the first few of the run that miss
  virtual task final_checks();
    int unsigned late_total;
    int unsigned drop_total;
    int unsigned mismatches;
    int unsigned final_from;
    int unsigned lo;
    int unsigned hi;
    super.final_checks();
    final_from = read_flow.size();
    read_counters();
    for (int i = final_from; i < read_flow.size(); i++)
      if (!read_in_range(i, lo, hi)) report_read(i, lo, hi);
    for (int i = 0; i < final_from; i++) begin
      if (read_in_range(i, lo, hi)) continue;
      mismatches++;
      if (mismatches <= 12) report_read(i, lo, hi);
    end
    if (mismatches > 12)
      hfh_log::error($sformatf("%0d reads during the run out of range", mismatches));
    foreach (env.ul_scoreboard.deadline_hi[f]) begin
      late_total += env.ul_scoreboard.deadline_lo[f];
      drop_total += env.ul_scoreboard.dropped_min[f];
    end
    hfh_log::info($sformatf("%0d messages sure to count DEADLINE, %0d DROPPED, %0d counter reads",
                            late_total, drop_total, read_flow.size()));
  endtask
endclass
