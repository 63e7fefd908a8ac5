module tb;
  import hfh_pkg::*;
  import hfh_flow_cfg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 300_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // DUT SIGNALS
  hfh_port_cfg_t    [NUM_PORTS-1:0]                  port_cfg;
  hfh_ul_flow_cfg_t [NUM_FLOWS-1:0]                  flow_cfg;
  logic             [          1:0][  NUM_FLOWS-1:0] flow_mapped;
  logic [1:0][NUM_FLOWS-1:0][IQ_BIT_W-1:0] flow_offset;
  hfh_ul_flow_ctl_t    [     NUM_FLOWS-1:0]             flow_ctl;
  logic                [UL_FMT_READERS-1:0]             fmt_req;
  logic                [UL_FMT_READERS-1:0][FLOW_W-1:0] fmt_flow;
  hfh_ul_flow_fmt_t    [UL_FMT_READERS-1:0]             fmt_data;
  logic                                                 offset_req;
  logic                                                 offset_copy;
  logic                [        FLOW_W-1:0]             offset_flow;
  hfh_ul_flow_offset_t                                  offset_data;
  hfh_table_sel_t   [NUM_PORTS-1:0]                  table_sel;
  logic                                              ul_stop;
  logic                                              ul_clear;
  hfh_time_t                                         local_time;
  logic                                              rf_start;
  logic             [NUM_PORTS-1:0]                  done_valid;
  hfh_ul_bf_done_t  [NUM_PORTS-1:0]                  done;
  logic             [NUM_PORTS-1:0][UL_RING_MAX-1:0] ring_good;
  logic             [NUM_PORTS-1:0][ UL_BFCNT_W-1:0] next_count;
  logic             [NUM_PORTS-1:0]                  protect_valid;
  logic             [NUM_PORTS-1:0][ UL_BFCNT_W-1:0] protect_count;
  logic                                              pick_valid;
  logic                                              pick_ready;
  hfh_ul_pick_t                                      pick;
  hfh_flow_evt_t                                     evt;
  logic             [NUM_PORTS-1:0]                  cw_due;
  hfh_ul_pick_t     [NUM_PORTS-1:0]                  cw_pick;
  logic             [NUM_PORTS-1:0]                  cw_taken;
  logic                                              dm_idle;
  logic                                              pk_room;
  logic [UL_TICK_W-1:0]                              sch_tick;

  hfh_tx_scheduler dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_port_cfg       (port_cfg),
      .regs_ul_flow_ctl    (flow_ctl),
      .sch_regs_ul_fmt_req (fmt_req),
      .sch_regs_ul_fmt_flow(fmt_flow),
      .regs_sch_ul_fmt     (fmt_data),
      .sch_regs_ul_offset_req (offset_req),
      .sch_regs_ul_offset_copy(offset_copy),
      .sch_regs_ul_offset_flow(offset_flow),
      .regs_sch_ul_offset     (offset_data),
      .regs_ul_table_sel   (table_sel),
      .regs_ul_stop        (ul_stop),
      .regs_ul_clear       (ul_clear),
      .tim_local_time      (local_time),
      .tu_hfh_rf_start     (rf_start),
      .fr_sch_bf_done_valid(done_valid),
      .fr_sch_bf_done      (done),
      .fr_sch_ring_good    (ring_good),
      .fr_sch_next_count   (next_count),
      .sch_fr_protect_valid(protect_valid),
      .sch_fr_protect_count(protect_count),
      .tn_sch_cw_due       (cw_due),
      .tn_sch_cw_pick      (cw_pick),
      .sch_tn_cw_taken     (cw_taken),
      .sch_dm_pick_valid   (pick_valid),
      .dm_sch_pick_ready   (pick_ready),
      .sch_dm_pick         (pick),
      .dm_sch_idle         (dm_idle),
      .pk_sch_room         (pk_room),
      .sch_regs_evt        (evt),
      .regs_sch_evt_ready  (evt_ready),
      .sch_pk_tick         (sch_tick)
  );

  // FLOW CONFIGURATION FILES
  // Read data is valid only in the cycle after the request and garbage otherwise
  always_comb begin
    for (int f = 0; f < NUM_FLOWS; f++) begin
      flow_ctl[f] = '{enable: flow_cfg[f].enable, port: flow_cfg[f].port, n_log2: flow_cfg[f].n_log2};
    end
  end

  always @(posedge clk) begin
    for (int r = 0; r < UL_FMT_READERS; r++) begin
      if (fmt_req[r]) begin
        fmt_data[r] <= '{
            width: flow_cfg[fmt_flow[r]].width,
            samples: flow_cfg[fmt_flow[r]].samples,
            compressed: flow_cfg[fmt_flow[r]].compressed,
            mantissa: flow_cfg[fmt_flow[r]].mantissa,
            budget: flow_cfg[fmt_flow[r]].budget
        };
      end else begin
        fmt_data[r] <= hfh_ul_flow_fmt_t'($urandom);
      end
    end
    if (offset_req) begin
      offset_data <= '{mapped: flow_mapped[offset_copy][offset_flow],
                       offset: flow_offset[offset_copy][offset_flow]};
    end else begin
      offset_data <= hfh_ul_flow_offset_t'($urandom);
    end
  end

  // COUNTER QUEUE
  // Always ready, ready at random, or, as the worst case the counter block allows, busy for
  // the 19 cycles of every BF that 68 events per BF leave over
  typedef enum {
    EVT_ALWAYS,
    EVT_RANDOM,
    EVT_WORST
  } evt_mode_e;

  logic        evt_ready = 1'b1;
  evt_mode_e   evt_mode = EVT_ALWAYS;
  int unsigned evt_ready_percent = 100;
  int unsigned evt_busy_cycles = 0;

  always @(posedge clk) begin
    case (evt_mode)
      EVT_RANDOM: evt_ready <= (($urandom % 100) < evt_ready_percent);
      EVT_WORST:  evt_ready <= (local_time.cycle >= CYCLE_W'(19));
      default:    evt_ready <= 1'b1;
    endcase
    if (!evt_ready) evt_busy_cycles++;
  end

  // TEST STATE
  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned ready_percent = 100;

  task automatic fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  // LOCAL TIME AND BF TICKS
  // The timing unit's pulse locks local time in the first cycle after reset, where local time
  // shows cycle 0. A later pulse shows the old local time in its own cycle and cycle 1 of Z=0,
  // X=0 in the next. Every pulse after the lock and every cycle 0 begin a local BF. The
  // scheduler's tick output counts the local BFs begun up to and in its cycle, and the model's
  // tick those begun before it.
  int unsigned tick = 0;
  int unsigned tick_prev = 0;
  bit          time_locked = 1'b0;
  bit          pulse_request = 1'b0;  // off-schedule pulse at the next cycle
  int unsigned pulses_sent = 0;
  int unsigned starts_seen = 0;  // local BF starts the tick was checked at
  bit          local_bf_start;

  assign rf_start = rst_n && (!time_locked || pulse_request);
  assign local_bf_start = rst_n && time_locked && (rf_start || (local_time.cycle == '0));

  always @(posedge clk) begin
    cycle <= cycle + 1;
    tick_prev <= tick;
    if (local_bf_start) tick <= tick + 1;
    if (!rst_n) begin
      time_locked <= 1'b0;
      local_time <= '0;
    end else begin
      if (rf_start) begin
        time_locked <= 1'b1;
        pulse_request <= 1'b0;
        if (time_locked) pulses_sent++;
        local_time.cycle <= CYCLE_W'(1);
        local_time.x <= '0;
        local_time.z <= '0;
      end else if (local_time.cycle == CYCLE_W'(BF_CYCLES - 1)) begin
        local_time.cycle <= '0;
        local_time.x <= local_time.x + 1'b1;
      end else begin
        local_time.cycle <= local_time.cycle + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (sch_tick != UL_TICK_W'(tick + int'(local_bf_start)))) begin
      fail($sformatf("BF tick %0d in local cycle %0d with pulse %b, expected %0d", sch_tick,
                     local_time.cycle, rf_start, UL_TICK_W'(tick + int'(local_bf_start))));
    end
    if (rst_n && local_bf_start) starts_seen++;
  end

  // PORT MODEL
  // Each port reports one BF every 87 cycles at its own phase, like a framer.
  typedef struct {
    bit          good;
    bit          jump;
    int unsigned z;
    int unsigned x;
    int unsigned rfn;
    int unsigned due_tick;  // local BF of the last beat
  } bf_rec_t;

  int unsigned port_phase      [NUM_PORTS];
  bit          port_running    [NUM_PORTS];
  int unsigned port_count      [NUM_PORTS];
  int unsigned port_z          [NUM_PORTS];
  int unsigned port_x          [NUM_PORTS];
  int unsigned port_rfn        [NUM_PORTS];
  int unsigned bad_percent = 0;
  int          port_jump_at    [NUM_PORTS];
  int          port_jump_x     [NUM_PORTS];
  int          port_jump2_at   [NUM_PORTS];
  int          port_jump2_x    [NUM_PORTS];
  int          port_rfn_load_at[NUM_PORTS];
  int unsigned jump_gap = 0;  // random jumps at least this many BFs apart when set
  int unsigned port_jumps      [NUM_PORTS];
  int unsigned port_rfn_load   [NUM_PORTS];
  int          port_newest     [NUM_PORTS];
  bf_rec_t     port_bfs        [NUM_PORTS] [int unsigned];
  int unsigned bf_tick = 0;
  int unsigned done_spread = 0;  // BF done up to this many cycles after the window start
  int unsigned done_wait       [NUM_PORTS];  // cycles to a pending BF done, 0 when none
  int unsigned done_lag = 0;  // BF done this many cycles after its last beat when set
  int unsigned port_beat_tick  [NUM_PORTS];  // local BF of the pending BF's last beat

  function automatic int unsigned ring_of(input int unsigned p);
    return port_cfg[p].ul_ring_bfs;
  endfunction

  // Distance from a protected BF to the last BF the framer may write, R - 2 and R - 4 at m = 1
  function automatic int unsigned overrun_limit(input int unsigned p);
    return ring_of(p) - ((port_cfg[p].option == 4'd1) ? 4 : 2);
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit done_now;
      done_valid[p] <= 1'b0;

      // The last beat and the ring write can come late in the BF's window. Without a lag the
      // last beat is taken to lie in the cycle before the done.
      done_now = 0;
      if (rst_n && port_running[p] && (local_time.cycle == CYCLE_W'(port_phase[p]))) begin
        if (done_lag != 0) begin
          done_wait[p] = done_lag;
          port_beat_tick[p] = tick + int'(local_bf_start);
        end else if (done_spread == 0) begin
          done_now = 1;
        end else begin
          done_wait[p] = 1 + ($urandom % done_spread);
        end
      end else if (done_wait[p] != 0) begin
        done_wait[p]--;
        done_now = (done_wait[p] == 0) && rst_n && port_running[p];
      end

      if (done_now) begin
        hfh_ul_bf_done_t d;
        bf_rec_t r;
        int unsigned slot;
        slot   = port_count[p] % ring_of(p);
        r.jump = (port_jump_at[p] == int'(port_count[p])) || (port_jump2_at[p] == int'(port_count[p]));
        if (r.jump) port_jumps[p]++;
        if (r.jump && (jump_gap != 0)) begin
          port_jump_at[p] = port_count[p] + jump_gap + ($urandom % jump_gap);
        end
        if (r.jump) begin
          if (port_jump2_at[p] == int'(port_count[p])) port_x[p] = port_jump2_x[p];
          else if (port_jump_x[p] >= 0) port_x[p] = port_jump_x[p];
          else port_x[p] = (port_x[p] + 5 + ($urandom % 50)) % 256;
        end
        if (port_rfn_load_at[p] == int'(port_count[p])) port_rfn[p] = port_rfn_load[p];
        r.good = (($urandom % 100) >= bad_percent) && !r.jump;
        r.z = port_z[p];
        r.x = port_x[p];
        r.rfn = port_rfn[p];
        r.due_tick = (done_lag != 0) ? port_beat_tick[p] : tick + int'(local_bf_start);
        port_bfs[p][port_count[p]] = r;
        d.port = PORT_W'(p);
        d.good = r.good;
        d.ring_idx = UL_RING_W'(slot);
        d.bf_count = UL_BFCNT_W'(port_count[p]);
        d.rfn = RFN_LOW_W'(port_rfn[p]);
        d.z = Z_W'(port_z[p]);
        d.x = X_W'(port_x[p]);
        d.stamp = UL_STAMP_W'(r.due_tick);
        done[p] <= d;
        done_valid[p] <= 1'b1;
        ring_good[p][slot] <= r.good;
        port_count[p]++;
        // The framer has begun the next BF by now, and sometimes the one after
        next_count[p] <= UL_BFCNT_W'(port_count[p] + (($urandom % 2) ? 1 : 0));
        port_x[p] = (port_x[p] + 1) % 256;
        if (port_x[p] == 0) begin
          port_z[p] = (port_z[p] + 1) % 150;
          if (port_z[p] == 0) port_rfn[p] = (port_rfn[p] + 1) % 4096;
        end
      end
    end
  end

  // FLOW MODEL
  typedef struct {
    int unsigned first;
    int unsigned slot;
    int unsigned z;
    int unsigned x;
    int unsigned rfn;
    int unsigned deadline;
  } msg_t;

  msg_t          flow_msgs            [NUM_FLOWS] [$];
  int            flow_start           [NUM_FLOWS];
  int unsigned   flow_seq             [NUM_FLOWS];
  int unsigned   flow_sent            [NUM_FLOWS];
  int unsigned   flow_sent_after_jump [NUM_FLOWS];
  int unsigned   flow_sent_after_jump2[NUM_FLOWS];
  int unsigned   flow_dropped         [NUM_FLOWS];
  int unsigned   flow_sent_window     [NUM_FLOWS];  // first BF in [window_from, window_to)
  int unsigned   window_from = 0;
  int unsigned   window_to = 0;
  int unsigned   flow_late            [NUM_FLOWS];
  hfh_ul_pick_t  expect_out           [        $];
  int unsigned   expect_evt_valid = 0;
  hfh_flow_evt_t expect_evt;
  int unsigned   max_wait = 0;
  int unsigned   due_cycle            [NUM_FLOWS] [$];
  int unsigned   resolve_order        [        $];
  int unsigned   total_sent = 0;
  int unsigned   total_dropped = 0;
  int unsigned   total_late = 0;

  function automatic int unsigned n_of(input int unsigned f);
    return 1 << flow_cfg[f].n_log2;
  endfunction

  function automatic bit flow_active(input int unsigned f);
    return flow_cfg[f].enable && port_cfg[flow_cfg[f].port].enable && !ul_clear;
  endfunction

  // Group tracking at every BF done, after any decision of the same cycle as in the DUT
  task automatic track_groups();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (done_valid[p]) port_newest[p] = done[p].bf_count;
    end
    for (int f = 0; f < NUM_FLOWS; f++) begin
      int unsigned p;
      int unsigned n;
      bit jump;
      p = flow_cfg[f].port;
      if (!flow_active(f)) begin
        flow_start[f] = -1;
        flow_msgs[f].delete();
        due_cycle[f].delete();
        flow_seq[f] = 0;
      end else if (done_valid[p]) begin
        n = n_of(f);
        jump = port_bfs[p][done[p].bf_count].jump;
        if ((done[p].x % n) == 0) flow_start[f] = done[p].bf_count;
        else if (jump) flow_start[f] = -1;
        if (((done[p].x % n) == n - 1) && (flow_start[f] >= 0)
            && (done[p].bf_count == flow_start[f] + n - 1)) begin
          msg_t m;
          bf_rec_t r;
          r = port_bfs[p][flow_start[f]];
          m.first = flow_start[f];
          m.slot = flow_start[f] % ring_of(p);
          m.z = r.z;
          m.x = r.x;
          m.rfn = r.rfn;
          m.deadline = port_bfs[p][done[p].bf_count].due_tick + flow_cfg[f].budget;
          flow_msgs[f].push_back(m);
          due_cycle[f].push_back(cycle);
          flow_start[f] = -1;
        end
      end
    end
  endtask

  // Message data bytes as the specification counts them
  function automatic int unsigned wire_bytes(input int unsigned f);
    int unsigned samples;
    int unsigned mantissa;
    int unsigned rest;
    samples = flow_cfg[f].samples * n_of(f);
    if (!flow_cfg[f].compressed) return (2 * flow_cfg[f].width * samples + 7) / 8;
    mantissa = flow_cfg[f].mantissa;
    rest = samples % 12;
    return (samples / 12) * (1 + 3 * mantissa) + ((rest != 0) ? 1 + (2 * rest * mantissa + 7) / 8 : 0);
  endfunction

  // Decision check at the DUT's resolution point
  function automatic int unsigned copy_for(input int unsigned f, input int unsigned rfn);
    hfh_table_sel_t sel;
    logic [7:0] diff;
    sel  = table_sel[flow_cfg[f].port];
    diff = 8'(rfn) - sel.flip_rfn;
    return (sel.pending && diff[7]) ? !sel.active : sel.active;
  endfunction

  function automatic bit mapped_for(input int unsigned f, input int unsigned rfn);
    return flow_mapped[copy_for(f, rfn)][f];
  endfunction

  // RING PROTECTION MODEL
  // Every IQ pick is protected from its decision until the demapper's own protection shows it,
  // two cycles after it was taken. The oldest is the one farthest behind the framer.
  int unsigned taken_count[2][$];  // ports and first BFs taken one and two cycles ago
  int unsigned protect_checks = 0;
  int unsigned protect_far_max = 0;

  function automatic void protect_add(inout bit valid[NUM_PORTS], inout int unsigned far[NUM_PORTS],
                                      inout int unsigned first[NUM_PORTS], input int unsigned p,
                                      input int unsigned count);
    int unsigned behind;
    behind = 16'(next_count[p] - UL_BFCNT_W'(count));
    if (!valid[p] || (behind > far[p])) begin
      valid[p] = 1;
      far[p]   = behind;
      first[p] = count;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && ul_clear) begin
      expect_out.delete();
      expect_evt_valid = 0;
      taken_count[0].delete();
      taken_count[1].delete();
      track_groups();
    end else if (rst_n) begin
      bit          protect_on   [NUM_PORTS];
      int unsigned protect_far  [NUM_PORTS];
      int unsigned protect_first[NUM_PORTS];

      foreach (protect_on[p]) protect_on[p] = 0;
      foreach (expect_out[i]) begin
        if (!expect_out[i].cw) begin
          protect_add(protect_on, protect_far, protect_first, expect_out[i].port,
                      expect_out[i].bf_count);
        end
      end
      for (int age = 0; age < 2; age++) begin
        for (int i = 0; i + 1 < taken_count[age].size(); i += 2) begin
          protect_add(protect_on, protect_far, protect_first, taken_count[age][i],
                      taken_count[age][i+1]);
        end
      end
      taken_count[1] = taken_count[0];
      taken_count[0].delete();

      // Event one cycle after the decision
      if (expect_evt_valid != 0) begin
        if (!evt.valid || (evt.id != expect_evt.id) || (evt.flow != expect_evt.flow)) begin
          fail($sformatf(
               "event %0d/%0d/%0d, expected %0d/%0d",
               evt.valid,
               evt.id,
               evt.flow,
               expect_evt.id,
               expect_evt.flow
               ));
        end
      end else if (evt.valid) begin
        fail($sformatf("unexpected event %0d for flow %0d", evt.id, evt.flow));
      end
      expect_evt_valid = 0;

      if (dut.u_pick.resolve_decided) begin
        int unsigned f;
        int unsigned p;
        int unsigned n;
        int unsigned r;
        bit all_good;
        bit overwritten;
        bit pass;
        bit late;
        logic [15:0] late_by;
        logic [UL_BFCNT_W-1:0] newest;
        msg_t m;
        f = dut.s3_flow_q;
        p = flow_cfg[f].port;
        n = n_of(f);
        r = ring_of(p);
        resolve_order.push_back(f);
        if (flow_msgs[f].size() == 0) begin
          fail($sformatf("flow %0d resolved with no message due", f));
        end else begin
          m = flow_msgs[f].pop_front();
          if (cycle - due_cycle[f][0] > max_wait) max_wait = cycle - due_cycle[f][0];
          void'(due_cycle[f].pop_front());

          if (dut.u_pick.s3_head_q.count != UL_BFCNT_W'(m.first)) begin
            fail($sformatf(
                 "flow %0d resolved first BF %0d, expected %0d", f, dut.u_pick.s3_head_q.count, m.first));
          end
          all_good = 1;
          for (int i = 0; i < n; i++) all_good &= ring_good[p][(m.slot+i)%r];
          newest = next_count[p] - UL_BFCNT_W'(1);
          overwritten = ((newest - UL_BFCNT_W'(m.first)) > UL_BFCNT_W'(overrun_limit(p)));
          pass = all_good && !overwritten && mapped_for(f, m.rfn);
          late_by = 16'(tick_prev - m.deadline);
          late = (late_by != 0) && !late_by[15];
          if (dut.u_pick.s3_pass != pass) begin
            fail($sformatf(
                 "flow %0d first %0d pass %0d, expected %0d (good %0d old %0d)",
                 f,
                 m.first,
                 dut.u_pick.s3_pass,
                 pass,
                 all_good,
                 overwritten
                 ));
          end
          if (pass) begin
            hfh_ul_pick_t e;
            e = '0;
            e.flow = FLOW_W'(f);
            e.port = PORT_W'(p);
            e.ring_idx = UL_RING_W'(m.slot);
            e.bf_count = UL_BFCNT_W'(m.first);
            e.seq = SEQ_W'(flow_seq[f]);
            e.rfn = RFN_LOW_W'(m.rfn);
            e.z = Z_W'(m.z);
            e.x = X_W'(m.x);
            e.data_bytes = MSG_BYTE_W'(wire_bytes(f));
            e.compressed = flow_cfg[f].compressed;
            e.width = flow_cfg[f].width;
            e.mantissa = flow_cfg[f].mantissa;
            e.samples = flow_cfg[f].samples;
            e.n_log2 = flow_cfg[f].n_log2;
            e.offset = flow_offset[copy_for(f, m.rfn)][f];
            e.option = port_cfg[p].option;
            e.ring_base = port_cfg[p].ul_ring_base;
            e.ring_bfs = port_cfg[p].ul_ring_bfs;
            e.deadline = UL_TICK_W'(m.deadline);
            expect_out.push_back(e);
            iq_push_cycle <= cycle;
            protect_add(protect_on, protect_far, protect_first, p, m.first);
            flow_seq[f]++;
            flow_sent[f]++;
            if ((port_jump_at[p] >= 0) && (m.first >= port_jump_at[p])) flow_sent_after_jump[f]++;
            if ((port_jump2_at[p] >= 0) && (m.first >= port_jump2_at[p])) flow_sent_after_jump2[f]++;
            if ((m.first >= window_from) && (m.first < window_to)) flow_sent_window[f]++;
            total_sent++;
            // Lateness is judged downstream, so a late pick only counts here
            if (late) begin
              flow_late[f]++;
              total_late++;
            end
          end else begin
            expect_evt_valid = 1;
            expect_evt.id = CNT_UL_DROPPED;
            expect_evt.flow = FLOW_W'(f);
            flow_dropped[f]++;
            total_dropped++;
          end
        end
      end

      // Demapper side
      if (pick_valid && pick_ready) begin
        if (expect_out.size() == 0) begin
          fail("pick without a passing decision");
        end else begin
          hfh_ul_pick_t e;
          e = expect_out.pop_front();
          if (!e.cw) begin
            taken_count[0].push_back(e.port);
            taken_count[0].push_back(e.bf_count);
          end
          if (pick !== e) begin
            fail($sformatf(
                 "pick flow %0d seq %0d count %0d slot %0d z %0d x %0d rfn %0d bytes %0d format %h deadline %0d, expected flow %0d seq %0d count %0d slot %0d z %0d x %0d rfn %0d bytes %0d format %h deadline %0d",
                 pick.flow,
                 pick.seq,
                 pick.bf_count,
                 pick.ring_idx,
                 pick.z,
                 pick.x,
                 pick.rfn,
                 pick.data_bytes,
                 {pick.compressed, pick.width, pick.mantissa, pick.samples, pick.n_log2},
                 pick.deadline,
                 e.flow,
                 e.seq,
                 e.bf_count,
                 e.ring_idx,
                 e.z,
                 e.x,
                 e.rfn,
                 e.data_bytes,
                 {e.compressed, e.width, e.mantissa, e.samples, e.n_log2},
                 e.deadline
                 ));
          end
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ((protect_valid[p] != protect_on[p])
            || (protect_on[p] && (protect_count[p] != UL_BFCNT_W'(protect_first[p])))) begin
          fail($sformatf("port %0d protection %0d/%0d, expected %0d/%0d", p, protect_valid[p],
                         protect_count[p], protect_on[p], protect_first[p]));
        end
        if (protect_on[p]) begin
          protect_checks++;
          if (protect_far[p] > protect_far_max) protect_far_max = protect_far[p];
        end
      end
      pick_ready <= (($urandom % 100) < ready_percent);
      track_groups();
    end
  end

  // CONTROL-WORD TUNNEL MODEL
  // Each port offers one control-word message at a time. After a pick it lowers due in the
  // next cycle, or offers its next message there when the gap is zero.
  bit          cw_on            [NUM_PORTS];
  int unsigned cw_gap_max = 0;
  int unsigned cw_wait          [NUM_PORTS];
  int unsigned cw_seq           [NUM_PORTS];
  int unsigned cw_port_sent     [NUM_PORTS];
  int unsigned cw_sent = 0;
  int unsigned cw_last_port = NUM_PORTS - 1;
  longint      iq_push_cycle = -1;  // last IQ pick queued
  longint      cw_push_cycle = -1;  // last control-word pick queued
  bit          newest_is_cw;

  assign newest_is_cw = (cw_push_cycle > iq_push_cycle);
  int unsigned iq_due_limit = BF_CYCLES;

  function automatic hfh_ul_pick_t make_cw_pick(input int unsigned p);
    hfh_ul_pick_t c;
    int unsigned t;
    t = option_tcw_bytes(port_cfg[p].option);
    c = '0;
    c.flow = FLOW_W'(p);
    c.cw = 1'b1;
    c.port = PORT_W'(p);
    c.seq = SEQ_W'(cw_seq[p]);
    c.rfn = RFN_LOW_W'($urandom);
    c.z = Z_W'($urandom_range(149));
    c.x = X_W'(64 * $urandom_range(3));
    c.data_bytes = MSG_BYTE_W'(t * $urandom_range(63, 1));
    c.width = WIDTH_W'(t);
    c.n_log2 = NLOG_W'(CW_NLOG2);
    return c;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || ul_clear) begin
      cw_due <= '0;
      for (int p = 0; p < NUM_PORTS; p++) cw_wait[p] = 0;
    end else begin
      if (cw_taken != '0) begin
        int unsigned p;
        p = 0;
        for (int q = 0; q < NUM_PORTS; q++) if (cw_taken[q]) p = q;
        if ($countones(cw_taken) != 1) fail($sformatf("control-word taken %b", cw_taken));
        if (!cw_due[p]) fail($sformatf("control-word pick of port %0d without due", p));
        if (ul_stop) fail("control-word pick under stop");
        for (int step = 1; ((cw_last_port + step) % NUM_PORTS) != p; step++) begin
          if (cw_due[(cw_last_port+step)%NUM_PORTS]) begin
            fail($sformatf("control-word pick of port %0d passed over port %0d", p,
                           (cw_last_port + step) % NUM_PORTS));
          end
        end
        if (newest_is_cw && (dut.pick_fifo_count != '0)) begin
          fail("control-word pick behind a waiting control-word pick");
        end
        if (dut.pick_fifo_count >= 4) fail("control-word pick into a full queue");
        for (int f = 0; f < NUM_FLOWS; f++) begin
          if (flow_active(f) && (due_cycle[f].size() != 0)
              && (cycle - due_cycle[f][0] > iq_due_limit)) begin
            fail($sformatf("control-word pick while flow %0d has been due for %0d cycles", f,
                           cycle - due_cycle[f][0]));
          end
        end
        expect_out.push_back(cw_pick[p]);
        cw_push_cycle <= cycle;
        cw_sent++;
        cw_port_sent[p]++;
        cw_seq[p]++;
        cw_last_port = p;
        cw_due[p] <= 1'b0;
        cw_wait[p] = (cw_gap_max == 0) ? 0 : $urandom_range(cw_gap_max);
        if (cw_on[p] && (cw_wait[p] == 0)) begin
          cw_due[p]  <= 1'b1;
          cw_pick[p] <= make_cw_pick(p);
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!cw_taken[p] && !cw_due[p] && cw_on[p]) begin
          if (cw_wait[p] == 0) begin
            cw_due[p]  <= 1'b1;
            cw_pick[p] <= make_cw_pick(p);
          end else begin
            cw_wait[p]--;
          end
        end
      end
    end
  end

  // DOWNSTREAM MODEL
  // With the model on, the demapper holds each accepted pick for a random time and leaves them
  // in order, and the packetizer's line room comes and goes in random runs. Off, both stay
  // idle so the other tests see the scheduler alone.
  bit          downstream_on = 0;
  int unsigned dm_hold_max = 0;
  int unsigned room_low_percent = 0;
  bit          dm_force_busy = 0;
  bit          pk_force_full = 0;
  int unsigned dm_release[$];
  int unsigned dm_held = 0;
  int unsigned room_run = 0;
  bit          room_state = 1;
  int unsigned cw_gated_busy = 0;  // cycles a control word was due and only the gate held it
  int unsigned cw_missed = 0;

  assign dm_idle = !downstream_on || ((dm_held == 0) && !dm_force_busy);
  assign pk_room = !downstream_on || (room_state && !pk_force_full);

  always @(posedge clk) begin
    if (!rst_n || ul_clear) begin
      dm_release.delete();
    end else begin
      if ((dm_release.size() != 0) && (cycle >= dm_release[0])) void'(dm_release.pop_front());
      if (downstream_on && pick_valid && pick_ready) begin
        int unsigned leave;
        leave = cycle + 1 + $urandom_range(dm_hold_max);
        if ((dm_release.size() != 0) && (leave < dm_release[$])) leave = dm_release[$];
        dm_release.push_back(leave);
      end
    end
    dm_held <= dm_release.size();
    if (room_run == 0) begin
      room_state <= (($urandom % 100) >= room_low_percent);
      room_run   <= 1 + $urandom_range(200);
    end else begin
      room_run <= room_run - 1;
    end
  end

  // Gate checks. A control-word pick needs line room, and either an idle demapper and empty
  // queue or an IQ pick as the newest queue entry to join. It must come in every cycle where
  // those and the IQ conditions hold.
  int unsigned cw_joined = 0;  // control-word picks queued behind an IQ pick

  always @(posedge clk) begin
    if (rst_n && !ul_clear) begin
      bit line_idle;
      bit behind_iq;
      line_idle = (dut.pick_fifo_count == '0) && dm_idle;
      behind_iq = (dut.pick_fifo_count != '0) && (dut.pick_fifo_count < 4) && !newest_is_cw;
      if ((cw_taken != '0) && !pk_room) fail("control-word pick without line room");
      if ((cw_taken != '0) && !line_idle && !behind_iq) begin
        fail("control-word pick with a busy demapper and no IQ pick to join");
      end
      if ((cw_taken != '0) && behind_iq) cw_joined++;
      if ((cw_due != '0) && !ul_stop && (dut.flow_due_q == '0) && !dut.walk_set_due
          && !dut.select_valid && !dut.s1_valid_q && !dut.s2_valid_q && !dut.s3_valid_q) begin
        if (!pk_room || (!line_idle && !behind_iq)) begin
          cw_gated_busy++;
        end else if (cw_taken == '0) begin
          cw_missed++;
          fail("control word due with line room and nothing of IQ due, but no pick");
        end
      end
    end
  end

  // Cycles where a control word waits, nothing of IQ is queued or in flight and a flow becomes
  // due. The checker's a_cw_after_iq rule must hold the control word back in them.
  int unsigned cw_due_edges = 0;

  always @(posedge clk) begin
    if (rst_n && !ul_clear && !ul_stop && (cw_due != '0) && dut.walk_set_due
        && (dut.flow_due_q == '0) && (dut.pick_fifo_count == '0) && !dut.select_valid
        && !dut.s1_valid_q && !dut.s2_valid_q && !dut.s3_valid_q) begin
      cw_due_edges++;
    end
  end

  task automatic cw_report();
    $display("%0d control-word picks, per port %0d %0d %0d %0d, %0d cycles with a flow becoming due",
             cw_sent, cw_port_sent[0], cw_port_sent[1], cw_port_sent[2], cw_port_sent[3],
             cw_due_edges);
  endtask

  // EDF ORDER
  // A pick must not pass over a flow that was eligible in the cycle before and still is.
  logic [NUM_FLOWS-1:0] eligible_prev = '0;
  logic                 picked_prev = 1'b0;
  logic [   FLOW_W-1:0] picked_flow_prev = '0;

  function automatic bit earlier(input logic [8:0] deadline_a, input int unsigned a,
                                 input logic [8:0] deadline_b, input int unsigned b);
    logic [8:0] diff;
    diff = deadline_a - deadline_b;
    return diff[8] || ((diff == 0) && (a < b));
  endfunction

  always @(posedge clk) begin
    if (rst_n && !ul_clear && dut.select_valid) begin
      int unsigned w;
      w = dut.select_flow;
      // The tree works on the eligibility of the cycle before, so a flow disabled in the
      // cycle of its pick is still picked and then loses the pick at resolution.
      if (!eligible_prev[w]) fail($sformatf("picked flow %0d was not eligible", w));
      for (int f = 0; f < NUM_FLOWS; f++) begin
        if ((f != w) && eligible_prev[f] && dut.flow_eligible[f]
            && !(picked_prev && (picked_flow_prev == FLOW_W'(f)))
            && earlier(
                dut.flow_deadline_q[f], f, dut.flow_deadline_q[w], w
            )) begin
          fail($sformatf("flow %0d picked ahead of flow %0d", w, f));
        end
      end
    end
    eligible_prev <= dut.flow_eligible;
    picked_prev <= dut.select_valid;
    picked_flow_prev <= dut.select_flow;
  end

  // CONFIGURATION HELPERS
  task automatic setup_ports(input int unsigned ports, input bit aligned);
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p] = '0;
      port_cfg[p].enable = (p < ports);
      port_cfg[p].option = 4'd5;
      port_cfg[p].ul_ring_bfs = UL_RING_W'(24 + 8 * (p % 2));
      port_phase[p] = aligned ? 10 : 5 + 19 * p;
      port_count[p] = 0;
      port_z[p] = (p * 37) % 150;
      port_x[p] = (p * 61) % 256;
      port_rfn[p] = 4000 + p;
      port_newest[p] = -1;
      next_count[p] <= '0;
      port_jump_at[p] = -1;
      port_jump_x[p] = -1;
      port_jump2_at[p] = -1;
      port_jump2_x[p] = 0;
      port_rfn_load_at[p] = -1;
      port_rfn_load[p] = 0;
      port_jumps[p] = 0;
    end
  endtask

  task automatic setup_flow(input int unsigned f, input int unsigned port, input int unsigned nlog,
                            input int unsigned budget);
    flow_cfg[f] = '0;
    flow_cfg[f].enable = 1'b1;
    flow_cfg[f].port = PORT_W'(port);
    flow_cfg[f].width = WIDTH_W'(8 + ($urandom % 13));
    flow_cfg[f].samples = SAMPLES_W'(1 + ($urandom % 12));
    flow_cfg[f].n_log2 = NLOG_W'(nlog);
    flow_cfg[f].budget = BUDGET_W'(budget);
    flow_mapped[0][f] = 1'b1;
    flow_mapped[1][f] = 1'b1;
    flow_offset[0][f] = IQ_BIT_W'($urandom);
    flow_offset[1][f] = IQ_BIT_W'($urandom);
  endtask

  task automatic start_ports();
    for (int p = 0; p < NUM_PORTS; p++) port_running[p] = port_cfg[p].enable;
  endtask

  task automatic run_bfs(input int unsigned count);
    repeat (count * BF_CYCLES) @(posedge clk);
  endtask

  task automatic drain();
    for (int p = 0; p < NUM_PORTS; p++) port_running[p] = 0;
    repeat (2 * BF_CYCLES) @(posedge clk);
  endtask

  task automatic final_checks(input bit all_resolved);
    if (expect_out.size() != 0) fail($sformatf("%0d picks never delivered", expect_out.size()));
    if (all_resolved) begin
      for (int f = 0; f < NUM_FLOWS; f++) begin
        if (flow_msgs[f].size() != 0) begin
          fail($sformatf("flow %0d has %0d messages never picked", f, flow_msgs[f].size()));
        end
      end
    end
    $display("%0d sent, %0d dropped, %0d late, longest wait %0d cycles", total_sent, total_dropped,
             total_late, max_wait);
  endtask

  // TESTS
  task automatic test_basic();
    setup_ports(2, 0);
    for (int f = 0; f < 12; f++) setup_flow(f * 5, f % 2, $urandom % 5, 2 + $urandom % 10);
    start_ports();
    run_bfs(300);
    drain();
    final_checks(1);
    if (total_sent < 500) fail("too few messages sent");
    if (total_late != 0) fail("deadline missed without load");
  endtask

  // Pulses off schedule at every cycle of a BF, in two cycles in a row and around cycle 0.
  // Each pulse begins a local BF in its own cycle, also inside a BF. The ports stay idle,
  // because the port model takes its BF phase from local time.
  task automatic pulse_at(input int unsigned local_cycle);
    while (local_time.cycle != CYCLE_W'(local_cycle)) @(negedge clk);
    pulse_request = 1'b1;
    @(negedge clk);
  endtask

  task automatic test_tick_resync();
    int unsigned starts_before;
    run_bfs(3);
    starts_before = starts_seen;
    for (int unsigned c = 0; c < BF_CYCLES; c++) begin
      pulse_at((c * 37 + $urandom % 3) % BF_CYCLES);
      repeat ($urandom % 200) @(negedge clk);
    end
    pulse_at(BF_CYCLES - 1);
    pulse_at(1);
    pulse_at(2);
    pulse_at(0);
    pulse_request = 1'b1;
    @(negedge clk);
    pulse_request = 1'b1;
    @(negedge clk);
    run_bfs(3);
    $display("%0d pulses, %0d local BF starts", pulses_sent, starts_seen - starts_before);
    if (pulses_sent != BF_CYCLES + 6) fail("pulses missing");
  endtask

  // Two pulses 1 to 10 cycles after a BF's last beat and before its done. Every BF ends a
  // message, which is due in the local BF of that beat.
  task automatic test_tick_resync_done();
    setup_ports(1, 0);
    port_phase[0] = 20 + $urandom % 40;
    for (int f = 0; f < 8; f++) setup_flow(f, 0, 0, 1 + f % 3);
    done_lag = 9 + $urandom % 3;
    start_ports();
    run_bfs(4);
    for (int i = 0; i < 16; i++) begin
      int unsigned first;
      int unsigned second;
      first  = 1 + $urandom % 9;
      second = first + 1 + $urandom % (10 - first);
      while (local_time.cycle != CYCLE_W'(port_phase[0])) @(negedge clk);
      pulse_at(port_phase[0] + first);
      pulse_at(second - first);
      run_bfs(3);
    end
    drain();
    final_checks(1);
    if (pulses_sent != 32) fail($sformatf("%0d pulses sent", pulses_sent));
    if (total_sent < 300) fail("too few messages sent");
  endtask

  // Messages piled up under stop leave in deadline order, ties to the lower flow
  task automatic test_edf_order(input bit ties);
    int unsigned expected[$];
    int unsigned keys[NUM_FLOWS];
    setup_ports(4, 0);
    for (int f = 0; f < NUM_FLOWS; f++) begin
      setup_flow(f, $urandom % 4, 4, ties ? 3 : $urandom % 40);
    end
    for (int p = 0; p < NUM_PORTS; p++) port_x[p] = 32 * p;
    ul_stop <= 1'b1;
    start_ports();
    run_bfs(20);
    for (int p = 0; p < NUM_PORTS; p++) port_running[p] = 0;
    repeat (BF_CYCLES) @(posedge clk);
    for (int f = 0; f < NUM_FLOWS; f++) begin
      if (flow_msgs[f].size() != 1) fail($sformatf("flow %0d has %0d due", f, flow_msgs[f].size()));
      keys[f] = flow_msgs[f][0].deadline;
      expected.push_back(f);
    end
    expected.sort() with (keys[item] * 64 + item);
    resolve_order.delete();
    ul_stop <= 1'b0;
    repeat (200) @(posedge clk);
    if (resolve_order.size() != NUM_FLOWS) fail($sformatf("%0d picks", resolve_order.size()));
    foreach (expected[i]) begin
      if ((i < resolve_order.size()) && (resolve_order[i] != expected[i])) begin
        fail($sformatf("pick %0d is flow %0d, expected flow %0d", i, resolve_order[i], expected[i]
             ));
      end
    end
    final_checks(1);
  endtask

  task automatic test_drops();
    setup_ports(3, 0);
    bad_percent = 4;
    for (int f = 0; f < 24; f++) setup_flow(f, f % 3, $urandom % 5, 4);
    flow_mapped[0][3] = 1'b0;
    flow_mapped[1][3] = 1'b0;
    start_ports();
    run_bfs(200);
    drain();
    final_checks(1);
    if (total_dropped < 20) fail("too few drops");
    for (int f = 0; f < 24; f++) begin
      if (flow_seq[f] != flow_sent[f]) fail($sformatf("flow %0d sequence skipped", f));
    end
  endtask

  task automatic test_deadline();
    setup_ports(1, 0);
    for (int f = 0; f < 8; f++) setup_flow(f, 0, 0, f % 2);
    start_ports();
    run_bfs(10);
    ul_stop <= 1'b1;
    run_bfs(3);
    ul_stop <= 1'b0;
    run_bfs(10);
    drain();
    final_checks(1);
    if (total_late == 0) fail("no deadline miss after a stop");
  endtask

  // BF done times that cross local BF starts from one BF to the next, with a backlog, so
  // most heads are complete when the previous pick resolves
  task automatic test_deadline_spread();
    setup_ports(2, 0);
    port_phase[0] = 60;
    port_phase[1] = 30;
    done_spread = 80;
    for (int f = 0; f < 16; f++) setup_flow(f, f % 2, f % 3, f % 4);
    start_ports();
    for (int round = 0; round < 6; round++) begin
      run_bfs(8);
      ul_stop <= 1'b1;
      run_bfs(4);
      ul_stop <= 1'b0;
    end
    run_bfs(10);
    drain();
    final_checks(1);
    if (total_sent < 200) fail("too few messages sent");
  endtask

  task automatic test_rate64();
    setup_ports(4, 1);
    for (int f = 0; f < NUM_FLOWS; f++) begin
      setup_flow(f, f % 4, 0, 1);
      flow_cfg[f].width   = WIDTH_W'(8);
      flow_cfg[f].samples = SAMPLES_W'(1);
    end
    start_ports();
    run_bfs(120);
    drain();
    final_checks(1);
    if (total_sent != NUM_FLOWS * 120) fail($sformatf("%0d sent", total_sent));
    if (total_late != 0) fail("deadline missed at full pick rate");
    if (max_wait >= BF_CYCLES) fail($sformatf("a pick waited %0d cycles", max_wait));
  endtask

  task automatic test_overwrite();
    setup_ports(2, 0);
    port_cfg[1].option = 4'd1;
    for (int f = 0; f < 10; f++) setup_flow(f, f % 2, f % 3, 6);
    start_ports();
    run_bfs(20);
    ul_stop <= 1'b1;
    run_bfs(40);
    ul_stop <= 1'b0;
    run_bfs(40);
    drain();
    final_checks(1);
    if (total_dropped < 40) fail("overwritten messages were not dropped");
  endtask

  // Picks wait in the queue far longer than a ring while the demapper takes nothing. Each
  // must be reported to its framer from its decision on, oldest first.
  task automatic test_queue_protect();
    setup_ports(2, 0);
    port_cfg[0].ul_ring_bfs = UL_RING_W'(20);
    port_cfg[1].option = 4'd1;
    port_cfg[1].ul_ring_bfs = UL_RING_W'(32);
    for (int f = 0; f < 12; f++) setup_flow(f, f % 2, f % 3, 1 + $urandom % 4);
    start_ports();
    repeat (4) begin
      ready_percent = 0;
      run_bfs(30 + $urandom % 20);
      ready_percent = 100;
      run_bfs(5 + $urandom % 10);
    end
    drain();
    final_checks(1);
    $display("%0d protected port cycles, oldest %0d BFs behind the framer", protect_checks,
             protect_far_max);
    if (protect_far_max < 40) fail("no pick waited longer than a ring");
    if (total_dropped == 0) fail("no message was lost behind the waiting picks");
  endtask

  // X jumps on three ports, one of them while messages wait under a stop
  task automatic test_jump();
    setup_ports(3, 0);
    for (int f = 0; f < 30; f++) setup_flow(f, f % 3, $urandom % 5, 3 + $urandom % 6);
    port_jump_at[0] = 40;
    port_jump_at[1] = 77;
    port_jump_at[2] = 120;
    start_ports();
    run_bfs(115);
    ul_stop <= 1'b1;
    run_bfs(10);
    ul_stop <= 1'b0;
    run_bfs(60);
    drain();
    final_checks(1);
  endtask

  // Messages wait under a stop while their port jumps, once onto an aligned X and once
  // into the middle of every group. Every group completed before or after the jump
  // must still be decided, and the short groups after it must be sent.
  task automatic test_jump_wait();
    setup_ports(2, 0);
    for (int f = 0; f < 20; f++) setup_flow(f, f % 2, (f / 2) % 5, 2 + $urandom % 6);
    port_x[0] = 100;
    port_x[1] = 33;
    port_jump_at[0] = 21;
    port_jump_at[1] = 19;
    port_jump_x[0] = 192;
    port_jump_x[1] = 71;
    start_ports();
    run_bfs(14);
    ul_stop <= 1'b1;
    run_bfs(12);
    ul_stop <= 1'b0;
    run_bfs(30);
    drain();
    final_checks(1);
    for (int f = 0; f < 20; f++) begin
      if ((flow_cfg[f].n_log2 <= 2) && (flow_sent_after_jump[f] == 0)) begin
        fail($sformatf("flow %0d sent nothing after the jump", f));
      end
    end
    if (total_dropped == 0) fail("the group on the jump was not dropped");
  endtask

  // Two jumps on each port while the messages wait, the second into a Z wrap on one port
  task automatic test_jump_twice();
    setup_ports(2, 0);
    for (int f = 0; f < 20; f++) setup_flow(f, f % 2, (f / 2) % 5, 2 + $urandom % 6);
    port_jump_at[0] = 17;
    port_jump_at[1] = 16;
    port_jump_x[0] = 130;
    port_jump_x[1] = 9;
    port_jump2_at[0] = 24;
    port_jump2_at[1] = 22;
    port_jump2_x[0] = 254;
    port_jump2_x[1] = 64;
    start_ports();
    run_bfs(14);
    ul_stop <= 1'b1;
    run_bfs(13);
    ul_stop <= 1'b0;
    run_bfs(30);
    drain();
    final_checks(1);
    for (int f = 0; f < 20; f++) begin
      if ((flow_cfg[f].n_log2 <= 1) && (flow_sent_after_jump2[f] == 0)) begin
        fail($sformatf("flow %0d sent nothing after the second jump", f));
      end
    end
  endtask

  // The radio frame number changes at X=192 without a jump, as when the framer loads a
  // decoded BFN, once while messages wait and once while they flow
  task automatic test_rfn_load();
    setup_ports(2, 0);
    for (int f = 0; f < 20; f++) setup_flow(f, f % 2, (f / 2) % 5, 2 + $urandom % 6);
    port_x[0] = 180;
    port_x[1] = 150;
    port_rfn[0] = 0;
    port_rfn[1] = 0;
    port_rfn_load_at[0] = 12;
    port_rfn_load_at[1] = 42;
    port_rfn_load[0] = 100;
    port_rfn_load[1] = 37;
    start_ports();
    run_bfs(8);
    ul_stop <= 1'b1;
    run_bfs(10);
    ul_stop <= 1'b0;
    run_bfs(50);
    drain();
    final_checks(1);
  endtask

  // Three or more jumps on one port while messages wait. Every group between the waiting
  // message and the last jump must still be sent or dropped in order.
  task automatic test_jump_many();
    setup_ports(1, 0);
    for (int f = 0; f < 10; f++) setup_flow(f, 0, f % 3, 4 + $urandom % 6);
    jump_gap = 4;
    port_jump_at[0] = 16;
    start_ports();
    run_bfs(12);
    ul_stop <= 1'b1;
    run_bfs(16);
    ul_stop <= 1'b0;
    jump_gap = 0;
    port_jump_at[0] = -1;
    run_bfs(20);
    drain();
    final_checks(1);
  endtask

  // Jumps two to three BFs apart while messages wait, eight or more during one wait on each
  // port, with messages of one, two and four BFs. The one-BF groups received between the
  // jumps in the last 16 BFs of the wait are still in the ring and must be sent.
  task automatic test_jump_dense();
    int unsigned jumps_before[NUM_PORTS];
    setup_ports(2, 0);
    for (int f = 0; f < 12; f++) setup_flow(f, f % 2, (f / 2) % 3, 3 + $urandom % 6);
    jump_gap = 2;
    port_jump_at[0] = 15;
    port_jump_at[1] = 16;
    start_ports();
    run_bfs(12);
    ul_stop <= 1'b1;
    for (int p = 0; p < 2; p++) jumps_before[p] = port_jumps[p];
    run_bfs(10);
    window_from = port_count[0];
    run_bfs(16);
    window_to = port_count[0];
    ul_stop <= 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (port_jumps[p] - jumps_before[p] < 8) begin
        fail($sformatf("port %0d jumped %0d times during the wait", p,
                       port_jumps[p] - jumps_before[p]));
      end
    end
    jump_gap = 0;
    port_jump_at[0] = -1;
    port_jump_at[1] = -1;
    run_bfs(20);
    drain();
    final_checks(1);
    for (int f = 0; f < 12; f++) begin
      if ((flow_cfg[f].n_log2 == 0) && (flow_sent_window[f] == 0)) begin
        fail($sformatf("flow %0d sent nothing from between the jumps", f));
      end
    end
  endtask

  // The demapper takes no pick for far longer than the ring holds while the port jumps every
  // few BFs, more often than the ports keep break positions for, so the waiting messages must
  // be dropped as they age out.
  task automatic test_jump_long();
    int unsigned jumps_before;
    setup_ports(1, 0);
    for (int f = 0; f < 10; f++) setup_flow(f, 0, f % 3, 3 + $urandom % 6);
    jump_gap = 2;
    port_jump_at[0] = 14;
    start_ports();
    run_bfs(12);
    ready_percent = 0;
    jumps_before = port_jumps[0];
    run_bfs(300);
    ready_percent = 100;
    if (port_jumps[0] - jumps_before < 80) begin
      fail($sformatf("port jumped %0d times during the wait", port_jumps[0] - jumps_before));
    end
    jump_gap = 0;
    port_jump_at[0] = -1;
    run_bfs(20);
    drain();
    final_checks(1);
    if (total_dropped < 100) fail("too few drops after the long wait");
  endtask

  // The same on four ports with 64 flows of every N, so the drops of stale heads must keep
  // pace with a full load of one-BF messages
  task automatic test_jump_long_full(input evt_mode_e mode);
    evt_mode = mode;
    evt_ready_percent = 70;
    setup_ports(4, 0);
    for (int f = 0; f < NUM_FLOWS; f++) setup_flow(f, f % 4, (f / 4) % 5, 2 + $urandom % 10);
    jump_gap = 2;
    for (int p = 0; p < NUM_PORTS; p++) port_jump_at[p] = 14 + p;
    start_ports();
    run_bfs(12);
    ready_percent = 0;
    run_bfs(200);
    ready_percent = 100;
    jump_gap = 0;
    for (int p = 0; p < NUM_PORTS; p++) port_jump_at[p] = -1;
    run_bfs(20);
    drain();
    final_checks(1);
    if (total_dropped < 2000) fail("too few drops after the long wait");
    if ((mode != EVT_ALWAYS) && (evt_busy_cycles == 0)) fail("the counter queue never pushed back");
  endtask

  // Drops of bad BFs on three ports while the counter queue pushes back
  task automatic test_drops_throttled(input evt_mode_e mode);
    evt_mode = mode;
    evt_ready_percent = 50;
    setup_ports(3, 0);
    bad_percent = 20;
    for (int f = 0; f < 48; f++) setup_flow(f, f % 3, $urandom % 3, 2 + $urandom % 8);
    jump_gap = 6;
    for (int p = 0; p < 3; p++) port_jump_at[p] = 10 + p;
    start_ports();
    run_bfs(150);
    jump_gap = 0;
    for (int p = 0; p < 3; p++) port_jump_at[p] = -1;
    drain();
    final_checks(1);
    if (total_dropped < 500) fail("too few drops");
    for (int f = 0; f < 48; f++) begin
      if (flow_seq[f] != flow_sent[f]) fail($sformatf("flow %0d sequence skipped", f));
    end
  endtask

  // Random jumps under traffic with bad BFs, short stops and backpressure
  task automatic test_jump_traffic();
    setup_ports(4, 0);
    for (int f = 0; f < 48; f++) setup_flow(f, f % 4, $urandom % 5, 2 + $urandom % 10);
    bad_percent = 3;
    ready_percent = 60;
    jump_gap = 12;
    void'($value$plusargs("JUMP_GAP=%d", jump_gap));
    for (int p = 0; p < NUM_PORTS; p++) port_jump_at[p] = 10 + $urandom % 20;
    start_ports();
    for (int i = 0; i < 8; i++) begin
      run_bfs(20 + $urandom % 20);
      ul_stop <= 1'b1;
      run_bfs(1 + $urandom % 3);
      ul_stop <= 1'b0;
    end
    drain();
    repeat (1000) @(posedge clk);
    final_checks(1);
  endtask

  // Flows switched on and off under traffic
  task automatic test_enable();
    setup_ports(4, 0);
    for (int f = 0; f < NUM_FLOWS; f++) begin
      setup_flow(f, f % 4, $urandom % 5, 2 + $urandom % 8);
      flow_cfg[f].enable = (f % 2 == 0);
    end
    ready_percent = 80;
    start_ports();
    for (int i = 0; i < 60; i++) begin
      int unsigned f;
      repeat (20 + $urandom % 150) @(posedge clk);
      f = $urandom % NUM_FLOWS;
      flow_cfg[f].enable = !flow_cfg[f].enable;
    end
    drain();
    final_checks(1);
  endtask

  task automatic test_stop_clear();
    setup_ports(4, 0);
    for (int f = 0; f < 40; f++) setup_flow(f, $urandom % 4, $urandom % 5, $urandom % 8);
    ready_percent = 70;
    start_ports();
    run_bfs(30);
    ul_stop <= 1'b1;
    run_bfs(2);
    ul_stop <= 1'b0;
    run_bfs(20);
    repeat ($urandom % 87) @(posedge clk);
    ul_stop  <= 1'b1;
    ul_clear <= 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) port_running[p] = 0;
    repeat (20) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_count[p]  = 0;
      port_newest[p] = -1;
    end
    ul_clear <= 1'b0;
    ul_stop  <= 1'b0;
    @(posedge clk);
    start_ports();
    run_bfs(60);
    drain();
    final_checks(1);
  endtask

  task automatic test_table_switch();
    setup_ports(2, 0);
    for (int f = 0; f < 16; f++) setup_flow(f, f % 2, $urandom % 4, 5);
    for (int f = 0; f < 16; f++) flow_mapped[1][f] = (f % 3) != 0;
    port_rfn[0] = 10;
    port_z[0] = 149;
    port_x[0] = 200;
    table_sel[0] = '{active: 1'b1, pending: 1'b1, flip_rfn: 8'd11};
    start_ports();
    run_bfs(150);
    for (int p = 0; p < NUM_PORTS; p++) port_running[p] = 0;
    repeat (2 * BF_CYCLES) @(posedge clk);
    table_sel[0].pending = 1'b0;
    start_ports();
    run_bfs(20);
    drain();
    final_checks(1);
  endtask

  // Compressed and uncompressed flows of every N, sizes from the compressed layout
  task automatic test_compressed();
    setup_ports(4, 0);
    for (int f = 0; f < 40; f++) begin
      setup_flow(f, f % 4, f % 5, 4 + $urandom % 8);
      flow_cfg[f].compressed = (f % 3) != 0;
      if (flow_cfg[f].compressed) begin
        flow_cfg[f].samples = SAMPLES_W'(1 + ($urandom % (2880 / flow_cfg[f].width)));
      end
      flow_cfg[f].mantissa = WIDTH_W'(8 + ($urandom % 9));
    end
    flow_cfg[1].samples = SAMPLES_W'(12);
    flow_cfg[2].width = WIDTH_W'(8);
    flow_cfg[2].samples = SAMPLES_W'(360);
    flow_cfg[2].mantissa = WIDTH_W'(16);
    start_ports();
    run_bfs(80);
    drain();
    final_checks(1);
    if (total_sent < 500) fail("too few messages sent");
  endtask

  task automatic test_backpressure();
    setup_ports(4, 0);
    for (int f = 0; f < 48; f++) setup_flow(f, f % 4, $urandom % 5, 10 + $urandom % 20);
    ready_percent = 30;
    start_ports();
    run_bfs(100);
    drain();
    repeat (2000) @(posedge clk);
    final_checks(1);
  endtask

  // Control words alone, always due on every port, so they go in strict rotation
  task automatic test_cw_idle();
    setup_ports(4, 0);
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 1;
    ready_percent = 50;
    repeat (4000) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 0;
    repeat (50) @(posedge clk);
    final_checks(1);
    cw_report();
    if (cw_sent < 500) fail("too few control-word picks");
    for (int p = 1; p < NUM_PORTS; p++) begin
      if ((cw_port_sent[p] + 1 < cw_port_sent[0]) || (cw_port_sent[p] > cw_port_sent[0])) begin
        fail("control-word picks not in rotation");
      end
    end
  endtask

  // IQ traffic with control words offered at random gaps and backpressure
  task automatic test_cw_mixed();
    setup_ports(4, 0);
    for (int f = 0; f < 40; f++) setup_flow(f, f % 4, $urandom % 5, 4 + $urandom % 10);
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 1;
    cw_gap_max = 300;
    ready_percent = 70;
    start_ports();
    run_bfs(200);
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 0;
    drain();
    repeat (1000) @(posedge clk);
    final_checks(1);
    cw_report();
    if (total_sent < 1000) fail("too few messages sent");
    if (cw_sent < 100) fail("too few control-word picks");
    if (total_late != 0) fail("deadline missed with control words");
    if (cw_due_edges == 0) fail("no control word met a flow becoming due");
  endtask

  // Full IQ pick rate with every port's control words always due. IQ keeps its rate and
  // control words fill the remaining cycles.
  task automatic test_cw_rate64();
    setup_ports(4, 1);
    for (int f = 0; f < NUM_FLOWS; f++) begin
      setup_flow(f, f % 4, 0, 1);
      flow_cfg[f].width   = WIDTH_W'(8);
      flow_cfg[f].samples = SAMPLES_W'(1);
    end
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 1;
    start_ports();
    run_bfs(120);
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 0;
    drain();
    final_checks(1);
    cw_report();
    if (total_sent != NUM_FLOWS * 120) fail($sformatf("%0d sent", total_sent));
    if (total_late != 0) fail("deadline missed at full pick rate");
    if (max_wait >= BF_CYCLES) fail($sformatf("a pick waited %0d cycles", max_wait));
    if (cw_sent < 120) fail("too few control-word picks at full IQ rate");
  endtask

  // No control-word pick under stop or clear, and picks resume after both
  task automatic test_cw_stop();
    int unsigned cw_before;
    setup_ports(4, 0);
    for (int f = 0; f < 24; f++) setup_flow(f, f % 4, $urandom % 5, 4 + $urandom % 8);
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 1;
    cw_gap_max = 40;
    ready_percent = 80;
    start_ports();
    for (int i = 0; i < 6; i++) begin
      run_bfs(10 + $urandom % 10);
      ul_stop <= 1'b1;
      run_bfs(1 + $urandom % 2);
      ul_stop <= 1'b0;
    end
    run_bfs(10);
    ul_stop  <= 1'b1;
    ul_clear <= 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) port_running[p] = 0;
    repeat (20) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_count[p]  = 0;
      port_newest[p] = -1;
    end
    ul_clear <= 1'b0;
    ul_stop  <= 1'b0;
    cw_before = cw_sent;
    @(posedge clk);
    start_ports();
    run_bfs(40);
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 0;
    drain();
    final_checks(1);
    cw_report();
    if (cw_sent - cw_before < 20) fail("control-word picks did not resume after the clear");
  endtask

  // Control words due beside short IQ messages while the demapper stays busy, so a control
  // word can only be queued directly behind an IQ pick. Every such pick goes there, none
  // passes a due IQ message, and the picks go on once the demapper is idle again.
  task automatic test_cw_join();
    int unsigned cw_before;
    setup_ports(4, 0);
    for (int f = 0; f < 8; f++) setup_flow(f, f % 4, 0, 4 + $urandom % 4);
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 1;
    cw_gap_max = 100;
    ready_percent = 60;
    downstream_on = 1;
    dm_force_busy = 1;
    start_ports();
    run_bfs(300);
    cw_report();
    $display("%0d control-word picks joined an IQ pick", cw_joined);
    if (cw_sent < 100) fail("too few control-word picks behind IQ picks");
    if (cw_joined != cw_sent) fail("control-word pick with a busy demapper and no IQ to join");
    drain();
    repeat (300) @(posedge clk);
    cw_before = cw_sent;
    repeat (2000) @(posedge clk);
    if (cw_sent != cw_before) fail("control-word pick with a busy demapper and nothing queued");
    dm_force_busy = 0;
    repeat (300) @(posedge clk);
    if (cw_sent - cw_before < 4) fail("control-word picks did not resume with an idle demapper");
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 0;
    repeat (1000) @(posedge clk);
    final_checks(1);
    if (total_late != 0) fail("deadline missed with control words");
  endtask

  // IQ traffic and control words behind a busy demapper and a packetizer that comes and goes,
  // then each gate held alone on an otherwise idle line
  task automatic test_cw_gated();
    int unsigned cw_before;
    setup_ports(4, 0);
    for (int f = 0; f < 20; f++) setup_flow(f, f % 4, $urandom % 5, 4 + $urandom % 10);
    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 1;
    cw_gap_max = 200;
    ready_percent = 70;
    downstream_on = 1;
    dm_hold_max = 40;
    room_low_percent = 40;
    start_ports();
    run_bfs(200);
    drain();
    repeat (500) @(posedge clk);
    cw_report();
    $display("%0d cycles with a control word held by the gate", cw_gated_busy);
    if (cw_sent < 50) fail("too few control-word picks behind the gate");
    if (cw_gated_busy == 0) fail("the gate never held a control word");

    // Packetizer full
    dm_hold_max = 20;
    room_low_percent = 0;
    pk_force_full = 1;
    repeat (300) @(posedge clk);
    cw_before = cw_sent;
    repeat (2000) @(posedge clk);
    if (cw_sent != cw_before) fail($sformatf("%0d control-word picks without line room",
                                             cw_sent - cw_before));
    pk_force_full = 0;
    repeat (300) @(posedge clk);
    if (cw_sent - cw_before < 4) fail("control-word picks did not resume with line room");

    // Demapper busy
    dm_force_busy = 1;
    repeat (300) @(posedge clk);
    cw_before = cw_sent;
    repeat (2000) @(posedge clk);
    if (cw_sent != cw_before) fail($sformatf("%0d control-word picks with a busy demapper",
                                             cw_sent - cw_before));
    dm_force_busy = 0;
    repeat (300) @(posedge clk);
    if (cw_sent - cw_before < 4) fail("control-word picks did not resume with an idle demapper");

    for (int p = 0; p < NUM_PORTS; p++) cw_on[p] = 0;
    repeat (1000) @(posedge clk);
    final_checks(1);
    if (total_late != 0) fail("deadline missed with control words");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    port_cfg = '0;
    flow_cfg = '0;
    flow_mapped = '0;
    table_sel = '0;
    ul_stop = 1'b0;
    ul_clear = 1'b0;
    local_time = '0;
    done_valid = '0;
    done = '0;
    ring_good = '0;
    pick_ready = 1'b1;
    cw_due = '0;
    cw_pick = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_running[p] = 0;
      done_wait[p] = 0;
      cw_on[p] = 0;
      cw_wait[p] = 0;
      cw_seq[p] = 0;
      cw_port_sent[p] = 0;
    end
    for (int f = 0; f < NUM_FLOWS; f++) flow_start[f] = -1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "basic": test_basic();
      "tick_resync": test_tick_resync();
      "tick_resync_done": test_tick_resync_done();
      "edf_order": test_edf_order(0);
      "ties": test_edf_order(1);
      "drops": test_drops();
      "deadline": test_deadline();
      "deadline_spread": test_deadline_spread();
      "rate64": test_rate64();
      "overwrite": test_overwrite();
      "queue_protect": test_queue_protect();
      "stop_clear": test_stop_clear();
      "jump": test_jump();
      "jump_wait": test_jump_wait();
      "jump_twice": test_jump_twice();
      "rfn_load": test_rfn_load();
      "jump_traffic": test_jump_traffic();
      "jump_many": test_jump_many();
      "jump_dense": test_jump_dense();
      "jump_long": test_jump_long();
      "jump_long_full": test_jump_long_full(EVT_ALWAYS);
      "evt_random": test_jump_long_full(EVT_RANDOM);
      "evt_worst": test_jump_long_full(EVT_WORST);
      "drops_evt_random": test_drops_throttled(EVT_RANDOM);
      "drops_evt_worst": test_drops_throttled(EVT_WORST);
      "enable": test_enable();
      "table_switch": test_table_switch();
      "backpressure": test_backpressure();
      "compressed": test_compressed();
      "cw_idle": test_cw_idle();
      "cw_mixed": test_cw_mixed();
      "cw_rate64": test_cw_rate64();
      "cw_stop": test_cw_stop();
      "cw_gated": test_cw_gated();
      "cw_join": test_cw_join();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
