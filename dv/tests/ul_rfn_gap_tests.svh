// Radio frame number field, Z and X of every IQ message the MAC takes
class ul_rfn_gap_log extends hfh_frame_listener;
  bit [7:0]     rfn[NUM_FLOWS][$];
  bit [Z_W-1:0] z[NUM_FLOWS][$];
  bit [X_W-1:0] x[NUM_FLOWS][$];
  bit [7:0]     iq_type = 8'h80;

  virtual function void frame_done(hfh_eth_frame frame);
    int unsigned header;
    int unsigned at;
    bit more;
    header = 14;
    at = header;
    more = 1'b1;
    while (more && at + ECPRI_HDR_BYTES + MSG_HDR_BYTES <= frame.data.size()) begin
      int unsigned flow;
      more = frame.data[at][0];
      flow = frame.data[at+4];
      if (frame.data[at+1] == iq_type && flow < NUM_FLOWS) begin
        rfn[flow].push_back(frame.data[at+7]);
        z[flow].push_back(frame.data[at+8]);
        x[flow].push_back(frame.data[at+9]);
      end
      at += ECPRI_HDR_BYTES + {frame.data[at+2], frame.data[at+3]};
      at = header + ((at - header + 3) & ~3);
    end
  endfunction
endclass

// First BF that each port begins after its fault
class ul_rfn_gap_watch extends hfh_bf_listener;
  longint unsigned mark[NUM_PORTS];
  bit              armed[NUM_PORTS];
  bit              seen[NUM_PORTS];
  bit [Z_W-1:0]    z[NUM_PORTS];
  bit [X_W-1:0]    x[NUM_PORTS];
  int unsigned     beatless[NUM_PORTS];

  virtual function void bf_done(hfh_cpri_bf bf);
    if (!armed[bf.port] || seen[bf.port] || bf.index < mark[bf.port]) return;
    if (bf.beat_cycle.size() == 0) begin
      beatless[bf.port]++;
      return;
    end
    seen[bf.port] = 1'b1;
    z[bf.port] = bf.z;
    x[bf.port] = bf.x;
  endfunction
endclass

typedef enum {
  RFN_GAP_BETWEEN,      // fall between the X=128 and X=192 BFs of Z=10, before the first load
  RFN_GAP_BEFORE_BEAT,  // fall in the Z=0, X=0 window before its first beat
  RFN_GAP_ACROSS_WRAP,  // fall over several BFs around Z=0, X=0
  RFN_GAP_JUMP          // discontinuity over Z=0, X=0
} ul_rfn_gap_kind_e;

// Radio frame prediction across BFs lost to a fall of sync or skipped by a
// discontinuity. Ports 0 and 2 run at option 2, ports 1 and 3 at option 9.
// Every message's number is checked by the model and again here against the
// number worked out from the port's start, its first load and its Z wrap.
class ul_rfn_gap_test extends ul_base_test;
  ul_rfn_gap_kind_e kind;
  ul_rfn_gap_log    log;
  ul_rfn_gap_watch  watch;
  int unsigned      start_z[NUM_PORTS];
  int unsigned      start_x[NUM_PORTS];
  int unsigned      load_position[NUM_PORTS];  // first BF with the loaded number
  int unsigned      fault_position[NUM_PORTS];  // first BF after the fault
  int unsigned      next_z[NUM_PORTS];  // first BF begun after the fault
  int unsigned      next_x[NUM_PORTS];
  int unsigned      end_z;
  int unsigned      end_x = 240;
  int unsigned      faults_placed;
  bit               port_done[NUM_PORTS];

  function new(hfh_env env, string name);
    string suffix;
    int unsigned limit;
    super.new(env, name);
    if ($value$plusargs("PRINT_LIMIT=%d", limit)) hfh_log::print_limit = limit;
    suffix = name.substr(11, name.len() - 1);
    case (suffix)
      "between":     kind = RFN_GAP_BETWEEN;
      "before_beat": kind = RFN_GAP_BEFORE_BEAT;
      "across_wrap": kind = RFN_GAP_ACROSS_WRAP;
      "jump":        kind = RFN_GAP_JUMP;
      default:       $fatal(1, "%s: no such radio frame gap case", name);
    endcase
    log = new();
    watch = new();
    env.mac_tx.add_listener(log);
    foreach (env.pcs_rx[p]) env.pcs_rx[p].add_listener(watch);
  endfunction

  // BFs since Z = start_z, X = 0 of the port's first hyperframe
  function int unsigned position(int unsigned port, int unsigned z, int unsigned x);
    return ((z + Z_COUNT - start_z[port]) % Z_COUNT) * 256 + x;
  endfunction

  // Number the framer holds at a BF of the run, which takes at most one Z wrap
  function bit [7:0] expected_rfn(int unsigned port, int unsigned z, int unsigned x);
    if (position(port, z, x) < load_position[port]) return 8'd0;
    return 8'(start_rfn + (z < start_z[port] ? 1 : 0));
  endfunction

  virtual task body();
    setup_eth();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      setup_port(port, port % 2 == 0 ? 2 : 9);
      setup_flow(2 * port, port, 15, 2, 0);
      setup_flow(2 * port + 1, port, 12, 3, 3);
    end
    setup_table('0);
    start_timing();

    // Every port takes its first load in its first hyperframe, except where the
    // fall between the X=128 and X=192 BFs puts it off to the next
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      hfh_beat_spacing_e spacing;
      start_z[port] = kind == RFN_GAP_BETWEEN ? 10 : 149;
      start_x[port] = 100;
      end_z = (start_z[port] + 1) % Z_COUNT;
      load_position[port] = position(port, kind == RFN_GAP_BETWEEN ? end_z : start_z[port], 192);
      spacing = port < 2 && kind != RFN_GAP_JUMP ? BEATS_BACK_TO_BACK : BEATS_RANDOM;
      start_port(port, Z_W'(start_z[port]), X_W'(start_x[port]), -1, spacing);
    end

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      automatic int unsigned index = port;
      fork
        fault(index);
      join_none
    end
    while (faults_placed < NUM_PORTS) env.wait_cycles(1);

    // Run until every port is well past the next X=192
    while (!past_end()) begin
      if (env.cycle > 2000 * BF_CYCLES) begin
        hfh_log::error("ports did not reach the end of the run");
        break;
      end
      env.wait_cycles(BF_CYCLES);
    end
    stop_and_drain();
  endtask

  // Ports begin up to a BF apart
  function bit past_end();
    foreach (env.pcs_rx[p])
      if (env.pcs_rx[p].z == end_z && env.pcs_rx[p].x >= end_x) port_done[p] = 1'b1;
    foreach (port_done[p])
      if (!port_done[p]) return 1'b0;
    return 1'b1;
  endfunction

  // Wait until the port's PCS is sending BF (z, x)
  task automatic wait_window(int unsigned port, int unsigned z, int unsigned x);
    while (env.pcs_rx[port].z != z || env.pcs_rx[port].x != x) env.wait_cycles(1);
  endtask

  // Sync falls after the beats of BF (z, x) and returns for the BF that begins
  // the given number of windows later
  task automatic fall_after_beats(int unsigned port, int unsigned z, int unsigned x,
                                  int unsigned windows);
    hfh_pcs_rx_model pcs;
    longint unsigned at;
    pcs = env.pcs_rx[port];
    wait_window(port, z, x);
    while (pcs.current != null) env.wait_cycles(1);
    at = pcs.window_start + BF_CYCLES - 20;
    arm(port);
    pcs.lose_sync(at, env.rng.range(windows == 1 ? 1 : (windows - 1) * BF_CYCLES - 19,
                                    (windows - 1) * BF_CYCLES + 20));
    expected_sync_loss[port] = 1;
  endtask

  // Sync falls in cycle 0 of the window after BF (z, x), so that window sends
  // no beat, and returns for the BF that begins the given number of windows later
  task automatic fall_before_beat(int unsigned port, int unsigned z, int unsigned x,
                                  int unsigned windows);
    hfh_pcs_rx_model pcs;
    pcs = env.pcs_rx[port];
    wait_window(port, z, x);
    arm(port);
    pcs.lose_sync(pcs.window_start + BF_CYCLES,
                  env.rng.range((windows - 2) * BF_CYCLES + 1, (windows - 1) * BF_CYCLES));
    expected_sync_loss[port] = 1;
  endtask

  task automatic jump_after(int unsigned port, int unsigned z, int unsigned x, int unsigned bfs);
    wait_window(port, z, x);
    arm(port);
    env.pcs_rx[port].jump(bfs);
    expected_sequence[port] = 1;
  endtask

  function void arm(int unsigned port);
    watch.mark[port] = env.pcs_rx[port].bf_count;
    watch.armed[port] = 1'b1;
    hfh_log::info($sformatf("port %0d fault from the window of Z %0d X %0d at %0d", port,
                            env.pcs_rx[port].z, env.pcs_rx[port].x, env.cycle));
  endfunction

  function void expect_next(int unsigned port, int unsigned z, int unsigned x);
    next_z[port] = z;
    next_x[port] = x;
    fault_position[port] = position(port, z, x);
  endfunction

  task automatic fault(int unsigned port);
    case (kind)
      RFN_GAP_BETWEEN:
        if (port < 2) begin
          expect_next(port, 10, 152);
          fall_after_beats(port, 10, 151, 1);
        end else begin
          expect_next(port, 10, 161);
          fall_before_beat(port, 10, 159, 2);
        end
      RFN_GAP_BEFORE_BEAT: begin
        expect_next(port, 0, 1);
        fall_before_beat(port, 149, 255, 2);
      end
      RFN_GAP_ACROSS_WRAP:
        if (port < 2) begin
          expect_next(port, 0, 2);
          fall_after_beats(port, 149, 252, 6);
        end else begin
          expect_next(port, 0, 4);
          fall_before_beat(port, 149, 253, 7);
        end
      RFN_GAP_JUMP:
        if (port < 2) begin
          expect_next(port, 0, 4);
          jump_after(port, 149, 250, 9);
        end else begin
          expect_next(port, 0, 1);
          jump_after(port, 149, 255, 1);
        end
    endcase
    faults_placed++;
  endtask

  virtual task final_checks();
    super.final_checks();

    // The fault as intended
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!watch.seen[port] || watch.z[port] != next_z[port] || watch.x[port] != next_x[port])
        hfh_log::error($sformatf("port %0d: first BF after the fault is Z %0d X %0d, intended Z %0d X %0d",
                                 port, watch.z[port], watch.x[port], next_z[port],
                                 next_x[port]));
      if (watch.beatless[port] != 0)
        hfh_log::error($sformatf("port %0d: %0d BFs begun without a beat", port,
                                 watch.beatless[port]));
    end

    // Every message's number against the model and against the run
    for (int unsigned flow = 0; flow < 2 * NUM_PORTS; flow++) begin
      int unsigned port;
      int unsigned after_fault;
      int unsigned after_load;
      int unsigned wrong;
      string first_wrong;
      port = flow / 2;
      after_fault = 0;
      after_load = 0;
      wrong = 0;
      if (env.ul_scoreboard.rfn_unchecked[flow] != 0)
        hfh_log::error($sformatf("flow %0d: %0d messages without an expected radio frame number",
                                 flow, env.ul_scoreboard.rfn_unchecked[flow]));
      foreach (log.rfn[flow][i]) begin
        int unsigned at;
        bit [7:0] expected;
        at = position(port, log.z[flow][i], log.x[flow][i]);
        expected = expected_rfn(port, log.z[flow][i], log.x[flow][i]);
        if (log.rfn[flow][i] != expected) begin
          if (wrong == 0)
            first_wrong = $sformatf("Z %0d X %0d carries %0d, expected %0d", log.z[flow][i],
                                    log.x[flow][i], log.rfn[flow][i], expected);
          wrong++;
        end
        if (at >= fault_position[port] && at < position(port, end_z, 192)) after_fault++;
        if (at >= position(port, end_z, 192)) after_load++;
      end
      if (wrong != 0)
        hfh_log::error($sformatf("flow %0d port %0d: %0d of %0d messages carry another radio frame number, the first at %s",
                                 flow, port, wrong, log.rfn[flow].size(), first_wrong));
      if (after_fault == 0 || after_load == 0)
        hfh_log::error($sformatf("flow %0d: %0d messages between the fault and the next X=192, %0d after it",
                                 flow, after_fault, after_load));
      hfh_log::info($sformatf("flow %0d: %0d messages checked, %0d after the fault before X=192, %0d after",
                              flow, log.rfn[flow].size(), after_fault, after_load));
    end
  endtask
endclass
