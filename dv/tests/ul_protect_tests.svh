// Every BF the PCS models sent, kept for checks after the run
class ul_bf_log extends hfh_bf_listener;
  hfh_cpri_bf bfs[NUM_PORTS][$];

  virtual function void bf_done(hfh_cpri_bf bf);
    bfs[bf.port].push_back(bf);
  endfunction
endclass

// RING PROTECTION
// The MAC stalls for longer than the rings hold. Every message sent must
// carry the BFs of its own group, bit for bit, and since the IQ of every BF
// is random a rewritten slot shows. Messages around the stall may be sent or
// dropped, but each one not sent must count DROPPED, so the counter must
// equal the groups owed less the messages sent. PORTn_UL_OVERRUN may only
// count BFs that no sent message carries and that arrived while an earlier
// message of the port was due but not yet sent.
class ul_ring_protect_test extends ul_base_test;
  int unsigned options[NUM_PORTS];  // 0 leaves a port off
  int unsigned ring_least;
  ul_bf_log    bf_log;
  longint unsigned stall_from[$];
  longint unsigned stall_to[$];

  function new(hfh_env env, string name, int unsigned options[NUM_PORTS],
               int unsigned ring_least);
    super.new(env, name);
    this.options = options;
    this.ring_least = ring_least;
    expect_overrun = 1'b1;
    expect_no_deadline = 1'b0;
    bf_log = new();
    foreach (env.pcs_rx[p]) env.pcs_rx[p].add_listener(bf_log);
  endfunction

  // Three flows per port with N of 1, 4 and the largest the ring allows
  task automatic setup_port_flows(int unsigned port, int unsigned first);
    int unsigned capacity;
    int unsigned ring;
    int unsigned largest;
    capacity = 120 * option_mult(OPTION_W'(options[port]));
    ring = env.cfg.port[port].ul_ring_bfs;
    largest = 0;
    while ((2 << (largest + 1)) + 4 <= ring && largest < 4) largest++;
    if (capacity <= 120) begin
      setup_flow(first, port, 15, 2, 0);
      setup_flow(first + 1, port, 10, 1, 2);
      setup_flow(first + 2, port, 8, 2, largest);
    end else begin
      setup_flow(first, port, 16, 8, 0);
      setup_flow(first + 1, port, 12, 10, 2);
      setup_flow(first + 2, port, 20, 4, largest);
    end
  endtask

  task automatic stall(int unsigned bfs);
    longint unsigned start;
    start = env.cycle;
    stall_from.push_back(start);
    stall_to.push_back(start + longint'(bfs) * BF_CYCLES);
    env.mac_tx.hold = 1'b1;
    env.wait_until(stall_to[$]);
    env.mac_tx.hold = 1'b0;
  endtask

  virtual task body();
    int unsigned ring_max;
    longint unsigned relax_back;
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      if (options[port] != 0) setup_port(port, options[port], ring_least);
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      if (options[port] != 0) setup_port_flows(port, 4 * port);
    setup_table('0);
    ring_max = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      if (options[port] != 0) begin
        hfh_log::info($sformatf("port %0d option %0d ring %0d BFs", port, options[port],
                                env.cfg.port[port].ul_ring_bfs));
        if (env.cfg.port[port].ul_ring_bfs > ring_max) ring_max = env.cfg.port[port].ul_ring_bfs;
      end

    // Messages that can meet a stall may go either way, each drop counted
    env.ul_model.relax_counted = 1'b1;
    start_timing();
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      if (options[port] != 0) start_port(port, 8'(10 + 20 * port), 8'(37 * port));
    run_bfs(ring_max + 10);
    relax_back = longint'(ring_max + 18) * BF_CYCLES;
    env.ul_model.relax(env.cycle > relax_back ? env.cycle - relax_back : 0,
                       64'h7fff_ffff_ffff_ffff);

    // Just past one ring, three rings, then stalls and gaps of random length
    stall(ring_max + 4);
    run_bfs(ring_max);
    stall(3 * ring_max);
    run_bfs(ring_max);
    repeat (4) begin
      stall(ring_max + env.rng.range(1, 2 * ring_max));
      run_bfs(env.rng.range(ring_max / 2, ring_max + 10));
    end
    env.ul_model.relax_to = env.cycle + longint'(ring_max + 20) * BF_CYCLES;
    run_bfs(2 * ring_max + 40);
    stop_and_drain();
    check_overrun();
  endtask

  // Counted overruns against the BFs that could have been discarded
  task automatic check_overrun();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      bit carried[longint];
      int unsigned possible;
      bit [31:0] value;
      if (options[port] == 0) continue;
      foreach (env.ul_scoreboard.sent_log[i]) begin
        hfh_ul_message message;
        message = env.ul_scoreboard.sent_log[i];
        if (message.port != port) continue;
        for (int unsigned b = 0; b < (1 << message.n_log2); b++)
          carried[message.first_index + b] = 1'b1;
      end
      possible = 0;
      foreach (bf_log.bfs[port][i]) begin
        hfh_cpri_bf bf;
        bf = bf_log.bfs[port][i];
        if (carried.exists(bf.index) || bf.beat_cycle.size() == 0) continue;
        foreach (env.ul_scoreboard.sent_log[j]) begin
          hfh_ul_message message;
          longint unsigned n;
          message = env.ul_scoreboard.sent_log[j];
          n = 1 << message.n_log2;
          if (message.port != port || bf.index < message.first_index + n) continue;
          if (bf.beat_cycle[$] + BF_CYCLES < message.due_cycle ||
              bf.beat_cycle[0] > env.ul_scoreboard.sent_header[j])
            continue;
          possible++;
          break;
        end
      end
      env.regs.read_global_counter(HFH_GCNT_PORT0_UL_OVERRUN + port, value);
      hfh_log::info($sformatf("port %0d: PORT%0d_UL_OVERRUN %0d, at most %0d BFs could be discarded",
                              port, port, value, possible));
      if (value > possible)
        hfh_log::error($sformatf("port %0d UL_OVERRUN counter %0d, but only %0d BFs met a protected slot",
                                 port, value, possible));
    end
  endtask
endclass

// DEADLINE AT THE FIRST BEAT
// The MAC holds tready low from a message's last BF and releases it in a
// chosen cycle, so the first beat leaves in that cycle. The earliest deadline
// the specification allows is the last beat plus the budget, the latest one
// a BF later. Releases alternate between the earliest deadline, which must
// not count, and one cycle after the latest, which must.
class ul_release_plan extends hfh_bf_listener;
  hfh_mac_tx_model mac;
  int unsigned     budget;
  int unsigned     n;
  longint unsigned release_at[$];
  bit              late[$];
  int unsigned     planned;
  int unsigned     late_planned;
  int unsigned     limit = 8;
  bit              group_whole;  // the group's first BF was received

  virtual function void bf_done(hfh_cpri_bf bf);
    if (planned >= limit || !bf.complete) return;
    if (bf.x % n == 0) group_whole = 1'b1;
    if (!group_whole) return;
    if (bf.x % n == n - 2) mac.hold_until = bf.beat_cycle[$] + 4 * BF_CYCLES;
    if (bf.x % n == n - 1) begin
      bit is_late;
      longint unsigned at;
      is_late = planned % 2 == 1;
      at = bf.beat_cycle[$] + longint'(budget) * BF_CYCLES;
      if (is_late) at += BF_CYCLES + 1;
      mac.hold_until = at;
      release_at.push_back(at);
      late.push_back(is_late);
      planned++;
      if (is_late) late_planned++;
    end
  endfunction
endclass

class ul_first_beat_log extends hfh_frame_listener;
  longint unsigned first_beat[$];

  virtual function void frame_done(hfh_eth_frame frame);
    first_beat.push_back(frame.beat_cycle[0]);
  endfunction
endclass

// One flow, one message every 16 BFs, budget of 2 BFs
class ul_deadline_first_beat_test extends ul_base_test;
  ul_release_plan   plan;
  ul_first_beat_log beats;

  function new(hfh_env env, string name);
    super.new(env, name);
    expect_no_deadline = 1'b0;
    plan = new();
    plan.mac = env.mac_tx;
    plan.budget = 2;
    plan.n = 16;
    beats = new();
    env.pcs_rx[0].add_listener(plan);
    env.mac_tx.add_listener(beats);
  endfunction

  virtual task body();
    bit [31:0] value;
    setup_eth();
    setup_port(0, 3);
    setup_flow(0, 0, 12, 4, 4, plan.budget);
    setup_table('0);
    start_timing();
    start_port(0, 8'd40, 8'd3, 0, BEATS_BACK_TO_BACK);
    while (plan.planned < plan.limit) run_bfs(16);
    run_bfs(20);
    stop_and_drain();

    // Each planned release must have put the first beat in that very cycle
    foreach (plan.release_at[i]) begin
      int found;
      found = -1;
      foreach (beats.first_beat[j])
        if (beats.first_beat[j] >= plan.release_at[i] &&
            beats.first_beat[j] < plan.release_at[i] + 16 * BF_CYCLES) begin
          found = j;
          break;
        end
      if (found < 0)
        hfh_log::error($sformatf("no frame after the release in cycle %0d", plan.release_at[i]));
      else if (beats.first_beat[found] != plan.release_at[i])
        hfh_log::error($sformatf("%s case: first beat in cycle %0d, released in cycle %0d",
                                 plan.late[i] ? "late" : "on-time", beats.first_beat[found],
                                 plan.release_at[i]));
    end

    env.regs.read_flow_counter(0, HFH_CNT_UL_DEADLINE, value);
    hfh_log::info($sformatf("DEADLINE %0d, %0d of %0d first beats after the latest deadline",
                            value, plan.late_planned, plan.planned));
    if (value != plan.late_planned)
      hfh_log::error($sformatf("flow 0 DEADLINE counter %0d, expected %0d (first beats after the deadline)",
                               value, plan.late_planned));
  endtask
endclass

// UPLINK RESET RELEASED INSIDE A BF
// CTRL.UL_RESET is cleared while the ports are between the first and last
// beat of a BF whose X is 3 modulo 4. That BF may or may not be kept, it
// counts no PORTn_SEQUENCE, and every group that starts at the next BF must
// be sent.
class ul_reset_in_bf_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int unsigned offsets[3] = '{4, 8, 12};
    setup_eth();
    setup_port(0, 10);
    setup_port(1, 7);
    setup_flow(0, 0, 16, 6, 0);
    setup_flow(1, 0, 12, 5, 2);
    setup_flow(2, 1, 10, 3, 0);
    setup_flow(3, 1, 14, 2, 1);
    setup_table('0);
    start_timing();
    start_port(0, 8'd20, 8'd100, 0, BEATS_BACK_TO_BACK);
    start_port(1, 8'd77, 8'd20, 0, BEATS_BACK_TO_BACK);
    run_bfs(30);

    foreach (offsets[i]) begin
      longint unsigned released;
      hfh_cpri_bf cut;
      env.regs.ul_reset_set();
      env.regs.ul_reset_wait_cleared();
      run_bfs(3);

      // The write takes effect in the first cycle of its access phase, two
      // cycles after the transfer is started here
      while (!(env.pcs_rx[0].current != null && env.pcs_rx[0].current.x % 4 == 3 &&
               env.cycle + 2 == env.pcs_rx[0].window_start + offsets[i]))
        env.wait_cycles(1);
      cut = env.pcs_rx[0].current;
      env.regs.ul_reset_release();
      released = env.ul_model.unsure_until[0] - env.ul_model.unsure_margin;
      if (cut.beat_cycle.size() == 0 || released <= cut.beat_cycle[0] ||
          released >= env.pcs_rx[0].window_start + 16)
        hfh_log::error($sformatf("UL_RESET released in cycle %0d, not inside the BF from cycle %0d",
                                 released, env.pcs_rx[0].window_start));
      else
        hfh_log::info($sformatf("UL_RESET released %0d cycles into BF X %0d", released -
                                env.pcs_rx[0].window_start, cut.x));
      run_bfs(40);
    end
    stop_and_drain();
  endtask
endclass
