module tb;
  import hfh_pkg::*;

  localparam int unsigned QUARTER_CYCLES = CW_MSG_BFS * BF_CYCLES;
  localparam int unsigned HYPER_CYCLES = 4 * QUARTER_CYCLES;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;

  typedef enum int {
    MSG_COLLECT,
    MSG_DUE,
    MSG_PICKED
  } msg_state_e;

  class cw_message;
    int unsigned  port;
    int unsigned  z;
    int unsigned  xs;
    int unsigned  rfn;
    int unsigned  bytes;  // S * t when it was picked
    msg_state_e   state;
    bit           orphan;  // its port went off after the pick
    byte unsigned data                                        [$];
  endclass

  class tracker;
    bit          active;
    int unsigned z;
    int unsigned xs;
    int unsigned ns;  // next Ns expected
    bit          staged;
    bit          bad;
    cw_message   msg;
  endclass

  typedef struct {
    longint unsigned cycle;
    int unsigned     z;
    int unsigned     x;
    int unsigned     rfn;
    bit              good;
  } done_job_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  hfh_cw_cfg_t     [NUM_PORTS-1:0] cw_cfg;
  hfh_port_cfg_t   [NUM_PORTS-1:0] port_cfg;
  logic                            ul_stop;
  logic                            ul_clear;
  logic            [NUM_PORTS-1:0] cw_valid;
  hfh_cw_word_t    [NUM_PORTS-1:0] cw_word;
  logic            [NUM_PORTS-1:0] done_valid;
  hfh_ul_bf_done_t [NUM_PORTS-1:0] done;
  logic            [NUM_PORTS-1:0] due;
  hfh_ul_pick_t    [NUM_PORTS-1:0] pick;
  logic            [NUM_PORTS-1:0] taken;
  logic                            rd_valid;
  logic                            rd_ready;
  logic            [   PORT_W-1:0] rd_port;
  logic                            data_valid;
  logic                            data_ready;
  hfh_msg_beat_t                   data;
  hfh_global_evt_t [          1:0] evt;

  hfh_cw_tunnel_ul u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_cw_cfg         (cw_cfg),
      .regs_port_cfg       (port_cfg),
      .regs_ul_stop        (ul_stop),
      .regs_ul_clear       (ul_clear),
      .fr_tn_cw_valid      (cw_valid),
      .fr_tn_cw            (cw_word),
      .fr_sch_bf_done_valid(done_valid),
      .fr_sch_bf_done      (done),
      .tn_sch_cw_due       (due),
      .tn_sch_cw_pick      (pick),
      .sch_tn_cw_taken     (taken),
      .dm_tn_rd_valid      (rd_valid),
      .tn_dm_rd_ready      (rd_ready),
      .dm_tn_rd_port       (rd_port),
      .tn_dm_data_valid    (data_valid),
      .dm_tn_data_ready    (data_ready),
      .tn_dm_data          (data),
      .tn_regs_ul_evt      (evt)
  );

  // TEST KNOBS
  string test_name;
  int unsigned seed;
  int unsigned run_cycles;
  int unsigned word_bytes_class;  // 0 for a random option per port
  int unsigned ns_density;  // percent of subchannels selected, 100 for all
  bit all_quarters;
  bit coincide;
  int unsigned bad_per_10k;
  int unsigned jump_per_10k;
  int unsigned sync_per_10k;
  int unsigned take_delay_max;
  bit [NUM_PORTS-1:0] never_take;
  int unsigned read_delay_max;
  int unsigned ready_percent;
  int unsigned clear_per_100k;
  int unsigned toggle_per_100k;
  int unsigned held_toggle_percent;  // picks whose port goes off and on before the read
  int unsigned stop_per_1k;  // per cycle while a quarter's last BF report is on its way
  int unsigned done_lag_max;

  // STIMULUS STATE
  longint unsigned cycle;
  bit [NUM_PORTS-1:0] port_up;
  int unsigned phase[NUM_PORTS];
  int unsigned bf_z[NUM_PORTS];
  int unsigned bf_x[NUM_PORTS];
  int unsigned bf_rfn[NUM_PORTS];
  int unsigned sync_left[NUM_PORTS];
  longint unsigned last_done[NUM_PORTS];
  done_job_t done_jobs[NUM_PORTS][$];
  bit stimulus_on;
  int unsigned stop_left;
  int unsigned clear_left;
  int unsigned off_left[NUM_PORTS];
  bit off_request[NUM_PORTS];
  int unsigned held_toggles;
  int unsigned stop_drops;

  // MODEL STATE
  cw_message staged[NUM_PORTS][$];  // oldest first, at most two
  tracker word_track[NUM_PORTS];
  tracker done_track[NUM_PORTS];
  int unsigned model_seq[NUM_PORTS];
  int unsigned expect_drops[NUM_PORTS];
  int unsigned seen_drops[NUM_PORTS];
  int unsigned seen_global;
  int unsigned sent[NUM_PORTS];
  int unsigned read_count[NUM_PORTS];
  int unsigned errors;

  // SCHEDULER AND DEMAPPER MODELS
  int unsigned due_wait[NUM_PORTS];
  int unsigned take_delay[NUM_PORTS];
  int unsigned take_turn;
  cw_message read_queue[$];
  cw_message reading;
  int unsigned read_offset;
  int unsigned read_wait;
  bit requesting;
  bit overlap_reads;
  bit race_take;  // some picks land in the cycle a quarter of the port begins
  bit race_read;  // every read ends in the cycle a quarter of the port begins
  bit exact_lag;  // each BF report comes with the next BF's word
  int unsigned race_takes;
  int unsigned race_reads;

  function automatic void report(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int unsigned word_bytes(int unsigned port);
    return int'(option_tcw_bytes(port_cfg[port].option));
  endfunction

  function automatic int unsigned selected_count(int unsigned port);
    int unsigned count = 0;
    for (int unsigned ns = 0; ns < CW_NS_COUNT; ns++) count += cw_cfg[port].ns_select[ns];
    return count;
  endfunction

  function automatic bit port_active(int unsigned port);
    return cw_cfg[port].active && !ul_clear;
  endfunction

  // CONFIGURATION
  function automatic logic [OPTION_W-1:0] option_for(int unsigned bytes);
    case (bytes)
      1: return 4'd1;
      2: return 4'd2;
      4: return 4'd3;
      5: return 4'd4;
      8: return 4'd5;
      10: return 4'd6;
      16: begin
        logic [OPTION_W-1:0] wide[5] = '{4'd7, 4'd8, 4'd9, 4'd10, 4'd11};
        return wide[$urandom_range(4)];
      end
      default: return 4'($urandom_range(11, 1));
    endcase
  endfunction

  task automatic configure_port(int unsigned port);
    logic [CW_NS_COUNT-1:0] ns;
    logic [CW_XS_COUNT-1:0] xs;
    ns = '0;
    for (int unsigned bit_index = 1; bit_index < CW_NS_COUNT; bit_index++) begin
      ns[bit_index] = ($urandom_range(99) < ns_density);
    end
    if (ns == '0) ns[$urandom_range(63, 1)] = 1'b1;
    xs = all_quarters ? 4'hF : 4'($urandom_range(15, 1));
    port_cfg[port] = '0;
    port_cfg[port].option = option_for(word_bytes_class);
    cw_cfg[port] = '0;
    cw_cfg[port].ns_select = ns;
    cw_cfg[port].xs_select = xs;
  endtask

  task automatic set_port(int unsigned port, bit up);
    port_cfg[port].enable = up;
    cw_cfg[port].active = up;
    port_up[port] = up;
    done_jobs[port].delete();
    sync_left[port] = 0;
  endtask

  // REFERENCE MODEL
  // Written from the interface text: a quarter is staged when its first BF arrives, the older of
  // two staged messages gives way to a new quarter unless it has been picked, and a quarter is
  // due when its 64th BF is received, every BF directly after the one before and good.
  // A port going off keeps its picked messages, which are still read in full. An uplink reset
  // drops them with the reads.
  function automatic void model_clear_port(int unsigned port, bit reset);
    cw_message kept[$];
    if (reset) begin
      foreach (read_queue[i]) if (read_queue[i].port == port) read_queue[i].orphan = 1'b1;
      if ((reading != null) && (reading.port == port)) reading.orphan = 1'b1;
    end else begin
      foreach (staged[port][i])
      if (staged[port][i].state == MSG_PICKED) kept.push_back(staged[port][i]);
    end
    staged[port] = kept;
    word_track[port].active = 1'b0;
    done_track[port].active = 1'b0;
    model_seq[port] = 0;
  endfunction

  function automatic void model_remove(int unsigned port, cw_message msg);
    foreach (staged[port][i]) begin
      if (staged[port][i] == msg) begin
        staged[port].delete(i);
        return;
      end
    end
  endfunction

  function automatic void model_take(int unsigned port);
    cw_message msg = null;
    foreach (staged[port][i]) begin
      if ((msg == null) && (staged[port][i].state == MSG_DUE)) msg = staged[port][i];
    end
    if (msg == null) begin
      report($sformatf("port %0d picked with no message due", port));
      return;
    end
    msg.bytes = selected_count(port) * word_bytes(port);
    if (!pick[port].cw || (pick[port].flow != FLOW_W'(port)) || (pick[port].port != PORT_W'(port))
        || (int'(pick[port].seq) != model_seq[port]) || (int'(pick[port].z) != msg.z)
        || (int'(pick[port].x) != 64 * msg.xs) || (int'(pick[port].rfn) != msg.rfn)
        || (int'(pick[port].data_bytes) != msg.bytes)
        || (int'(pick[port].width) != word_bytes(
            port
        )) || (pick[port].n_log2 != 3'd6) || pick[port].compressed || (pick[port].mantissa != '0) ||
            (pick[port].samples != '0) || (pick[port].ring_idx != '0) ||
            (pick[port].bf_count != '0)) begin
      report($sformatf(
             "port %0d pick seq %0d z %0d x %0d rfn %0d bytes %0d width %0d, expected seq %0d z %0d x %0d rfn %0d bytes %0d width %0d",
             port,
             pick[port].seq,
             pick[port].z,
             pick[port].x,
             pick[port].rfn,
             pick[port].data_bytes,
             pick[port].width,
             model_seq[port],
             msg.z,
             64 * msg.xs,
             msg.rfn,
             msg.bytes,
             word_bytes(
                 port
             )
             ));
    end
    if (msg.data.size() != msg.bytes) begin
      report($sformatf("port %0d model holds %0d bytes for %0d", port, msg.data.size(), msg.bytes));
    end
    msg.state = MSG_PICKED;
    model_seq[port]++;
    sent[port]++;
    read_queue.push_back(msg);
  endfunction

  // Nothing is counted from the stop of an uplink reset on
  function automatic void count_drop(int unsigned port);
    if (ul_stop) stop_drops++;
    else expect_drops[port]++;
  endfunction

  function automatic void model_word(int unsigned port, int unsigned z, int unsigned x,
                                     logic [CW_WORD_W-1:0] word);
    tracker track = word_track[port];
    int unsigned ns = x % 64;
    int unsigned xs = x / 64;
    if (track.active && (z == track.z) && (xs == track.xs) && (ns == track.ns)) begin
      if (track.staged && cw_cfg[port].ns_select[ns]) begin
        for (int unsigned j = 0; j < word_bytes(port); j++) track.msg.data.push_back(word[8*j+:8]);
      end
      track.ns++;
      if (track.ns == 64) track.active = 1'b0;
      return;
    end
    if (track.active) begin
      // Cut by a discontinuity, nothing counted
      if (track.staged) model_remove(port, track.msg);
      track.active = 1'b0;
    end
    if ((ns != 0) || !cw_cfg[port].xs_select[xs]) return;
    track.active = 1'b1;
    track.z = z;
    track.xs = xs;
    track.ns = 1;
    track.staged = 1'b1;
    track.msg = null;
    if (staged[port].size() == 2) begin
      if (staged[port][0].state == MSG_DUE) begin
        staged[port].delete(0);
        count_drop(port);
      end else begin
        track.staged = 1'b0;
      end
    end
    if (track.staged) begin
      track.msg = new();
      track.msg.port = port;
      track.msg.z = z;
      track.msg.xs = xs;
      track.msg.state = MSG_COLLECT;
      staged[port].push_back(track.msg);
    end
  endfunction

  function automatic void model_done(int unsigned port, int unsigned z, int unsigned x,
                                     int unsigned rfn, bit good);
    tracker track = done_track[port];
    tracker words = word_track[port];
    int unsigned ns = x % 64;
    int unsigned xs = x / 64;
    if (track.active && (z == track.z) && (xs == track.xs) && (ns == track.ns)) begin
      track.bad |= !good;
      track.ns++;
      if (track.ns < 64) return;
      track.active = 1'b0;
      if (!track.staged) begin
        count_drop(port);
      end else if (track.bad) begin
        model_remove(port, track.msg);
        count_drop(port);
      end else begin
        track.msg.state = MSG_DUE;
      end
      return;
    end
    track.active = 1'b0;
    if ((ns != 0) || !cw_cfg[port].xs_select[xs]) return;
    if (!words.active || (words.z != z) || (words.xs != xs)) return;
    track.active = 1'b1;
    track.z = z;
    track.xs = xs;
    track.ns = 1;
    track.bad = !good;
    track.staged = words.staged;
    track.msg = words.msg;
    if (track.staged) track.msg.rfn = rfn % 256;
  endfunction

  function automatic void model_read_end(cw_message msg);
    if (msg.orphan) return;
    model_remove(msg.port, msg);
  endfunction

  // FRAMER STIMULUS
  task automatic advance_bf(int unsigned port);
    bf_x[port]++;
    if (bf_x[port] == 256) begin
      bf_x[port] = 0;
      bf_z[port]++;
      if (bf_z[port] == Z_COUNT) begin
        bf_z[port]   = 0;
        bf_rfn[port] = (bf_rfn[port] + 1) % 4096;
      end
    end
  endtask

  task automatic drive_framers();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      cw_valid[port]   = 1'b0;
      done_valid[port] = 1'b0;
      if (ul_clear) done_jobs[port].delete();
      if (stimulus_on && ((cycle % BF_CYCLES) == phase[port])) begin
        bit good = 1'b1;
        longint unsigned when;
        if ($urandom_range(9999) < jump_per_10k) begin
          bf_x[port] = ($urandom_range(1)) ? 64 * $urandom_range(3) : $urandom_range(255);
          if ($urandom_range(1)) bf_z[port] = $urandom_range(Z_COUNT - 1);
          good = 1'b0;
        end
        if (sync_left[port] != 0) begin
          sync_left[port]--;
          good = 1'b0;
        end else if ($urandom_range(9999) < sync_per_10k) begin
          sync_left[port] = $urandom_range(8);
          good = 1'b0;
        end
        if ($urandom_range(9999) < bad_per_10k) good = 1'b0;
        if (port_up[port] && !ul_stop) begin
          cw_valid[port] = 1'b1;
          cw_word[port].z = Z_W'(bf_z[port]);
          cw_word[port].x = X_W'(bf_x[port]);
          cw_word[port].word = {$urandom, $urandom, $urandom, $urandom};
          when = cycle + (exact_lag ? BF_CYCLES : $urandom_range(done_lag_max, 3));
          if (when <= last_done[port]) when = last_done[port] + 1;
          last_done[port] = when;
          done_jobs[port].push_back('{when, bf_z[port], bf_x[port], bf_rfn[port], good});
        end
        advance_bf(port);
      end
      if (port_up[port] && !ul_clear && (done_jobs[port].size() != 0)
          && (done_jobs[port][0].cycle <= cycle)) begin
        done_job_t job = done_jobs[port].pop_front();
        done_valid[port] = 1'b1;
        done[port] = '0;
        done[port].port = PORT_W'(port);
        done[port].good = job.good && !ul_stop;
        done[port].rfn = RFN_LOW_W'(job.rfn);
        done[port].z = Z_W'(job.z);
        done[port].x = X_W'(job.x);
        done[port].ring_idx = UL_RING_W'($urandom);
        done[port].bf_count = UL_BFCNT_W'($urandom);
      end
    end
  endtask

  // A quarter of the port begins in this cycle
  function automatic bit begin_now(int unsigned port);
    return stimulus_on && port_up[port] && !ul_stop && ((cycle % BF_CYCLES) == phase[port])
        && ((bf_x[port] % 64) == 0) && cw_cfg[port].xs_select[bf_x[port]/64];
  endfunction

  // SCHEDULER
  task automatic drive_scheduler();
    int chosen = -1;
    taken = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!due[port]) due_wait[port] = 0;
      else due_wait[port]++;
    end
    if (ul_stop) return;
    for (int unsigned step = 0; step < NUM_PORTS; step++) begin
      int unsigned port = (take_turn + step) % NUM_PORTS;
      bit ready_to_take = (due_wait[port] > take_delay[port]);
      if (race_take && (take_delay[port] == 0)) ready_to_take = begin_now(port);
      if ((chosen < 0) && due[port] && port_up[port] && ready_to_take) begin
        chosen = port;
      end
    end
    if (chosen >= 0) begin
      taken[chosen] = 1'b1;
      take_turn = chosen + 1;
      due_wait[chosen] = 0;
      take_delay[chosen] = never_take[chosen] ? NEVER : $urandom_range(take_delay_max);
      if (race_take && $urandom_range(1)) take_delay[chosen] = 0;
    end
  endtask

  // DEMAPPER
  task automatic drive_demapper();
    data_ready = ($urandom_range(99) < ready_percent);
    if (race_read && data_valid && data.last && (reading != null)) begin
      data_ready = begin_now(reading.port);
    end
    if (ul_clear) begin
      rd_valid = 1'b0;
      return;
    end
    // The next request can wait while the current message still streams
    if (!requesting && (read_queue.size() != 0)) begin
      if ((reading != null) && overlap_reads) begin
        requesting = 1'b1;
      end else if ((reading == null) && (read_wait == 0)) begin
        requesting = 1'b1;
      end else if (reading == null) begin
        read_wait--;
      end
    end
    rd_valid = requesting;
    rd_port  = requesting ? PORT_W'(read_queue[0].port) : PORT_W'($urandom);
  endtask

  task automatic check_beat();
    int unsigned left = reading.bytes - read_offset;
    int unsigned expect_bytes = (left > ROW_BYTES) ? ROW_BYTES : left;
    if ((int'(data.nbytes) != expect_bytes) || (data.last != (left <= ROW_BYTES))) begin
      report($sformatf(
             "port %0d beat at byte %0d has %0d bytes last %0d, expected %0d of %0d",
             reading.port,
             read_offset,
             data.nbytes,
             data.last,
             expect_bytes,
             reading.bytes
             ));
    end
    if (!reading.orphan) begin
      for (int unsigned j = 0; j < expect_bytes; j++) begin
        if (data.data[8*j+:8] !== reading.data[read_offset+j]) begin
          report($sformatf(
                 "port %0d data byte %0d is %h, expected %h",
                 reading.port,
                 read_offset + j,
                 data.data[8*j+:8],
                 reading.data[read_offset+j]
                 ));
          break;
        end
      end
    end
    read_offset += expect_bytes;
    if (data.last) begin
      model_read_end(reading);
      read_count[reading.port]++;
      reading   = null;
      read_wait = $urandom_range(read_delay_max);
    end
  endtask

  // CYCLE
  // Inputs change on the falling edge. The model then takes the settled values, which are the
  // ones the rising edge samples, in the order the interface gives: picks, words, BF reports,
  // and the end of a read.
  task automatic model_cycle();
    if (ul_clear) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) model_clear_port(port, 1'b1);
      read_queue.delete();
      reading = null;
      requesting = 1'b0;
      return;
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!port_active(port)) model_clear_port(port, 1'b0);
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      bit begins = cw_valid[port] && ((cw_word[port].x % 64) == 0)
          && cw_cfg[port].xs_select[cw_word[port].x/64];
      if (taken[port]) model_take(port);
      if (taken[port] && begins) race_takes++;
      if (data_valid && data_ready && data.last && (reading != null) && (reading.port == port)
          && begins) begin
        race_reads++;
      end
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (cw_valid[port] && port_active(port)) begin
        model_word(port, cw_word[port].z, cw_word[port].x, cw_word[port].word);
      end
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (done_valid[port] && port_active(port)) begin
        model_done(port, done[port].z, done[port].x, done[port].rfn, done[port].good);
      end
    end
    if (data_valid && data_ready) begin
      if (reading == null) report("data beat outside a read");
      else check_beat();
    end
    if (rd_valid && rd_ready) begin
      if (reading != null) report("read accepted while another streams");
      reading = read_queue.pop_front();
      read_offset = 0;
      requesting = 1'b0;
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (evt[lane].valid != evt[0].valid) report("drop events out of step");
    end
    if (evt[0].valid) begin
      int unsigned id = int'(evt[1].id);
      if (evt[0].id != GCNT_CW_DROPPED) report("global drop event has the wrong id");
      if ((id < GCNT_CW_BASE) || (((id - GCNT_CW_BASE) % 16) != int'(CW_CNT_DROPPED))
          || (id >= GCNT_CW_BASE + 16 * NUM_PORTS)) begin
        report($sformatf("port drop event id %0d", id));
      end else begin
        seen_drops[(id-GCNT_CW_BASE)/16]++;
      end
      seen_global++;
    end
  endtask

  // RESET AND PORT CHANGES
  function automatic bit last_report_stop();
    if (stop_per_1k == 0) return 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      foreach (done_jobs[port][i]) begin
        if (((done_jobs[port][i].x % 64) == 63) && ($urandom_range(999) < stop_per_1k)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An uplink reset stops intake and picks first, and clears the uplink some cycles later
  task automatic drive_controls();
    if (stop_left != 0) begin
      stop_left--;
      if (stop_left == 0) ul_clear = 1'b1;
    end else if (clear_left != 0) begin
      clear_left--;
      ul_clear = (clear_left != 0);
      ul_stop  = (clear_left != 0);
    end else if (($urandom_range(99_999) < clear_per_100k) || last_report_stop()) begin
      stop_left  = $urandom_range(2 * BF_CYCLES, 1);
      clear_left = $urandom_range(400, 2);
      ul_stop    = 1'b1;

      // Every other reset ends right where a BF of port 0 starts
      if ($urandom_range(1)) begin
        while (((cycle + clear_left) % BF_CYCLES) != phase[0]) clear_left++;
      end
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      bit busy = (reading != null) && (reading.port == port);
      foreach (read_queue[i]) busy |= (read_queue[i].port == port);
      if (!busy && ($urandom_range(99_999) < toggle_per_100k)) begin
        if (port_up[port]) begin
          set_port(port, 1'b0);
        end else begin
          configure_port(port);
          set_port(port, 1'b1);
        end
      end
    end

    // Off after a pick and on again, reconfigured, before its read
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (off_request[port]) begin
        off_request[port] = 1'b0;
        set_port(port, 1'b0);
        off_left[port] = ($urandom_range(3) == 0) ? 1 : $urandom_range(2 * BF_CYCLES, 1);
        held_toggles++;
      end else if (off_left[port] != 0) begin
        off_left[port]--;
        if (off_left[port] == 0) begin
          configure_port(port);
          set_port(port, 1'b1);
        end
      end
    end
  endtask

  task automatic toggle_after_pick();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (taken[port] && port_up[port] && ($urandom_range(99) < held_toggle_percent)) begin
        off_request[port] = 1'b1;
      end
    end
  endtask

  task automatic step(bit controls);
    @(negedge clk);
    cycle++;
    if (controls) drive_controls();
    drive_scheduler();
    drive_demapper();
    drive_framers();
    #2;
    model_cycle();
    if (controls) toggle_after_pick();
  endtask

  // TESTS
  task automatic set_knobs();
    run_cycles = 6 * HYPER_CYCLES;
    word_bytes_class = 0;
    ns_density = 40;
    all_quarters = 1'b0;
    coincide = 1'b0;
    bad_per_10k = 0;
    jump_per_10k = 0;
    sync_per_10k = 0;
    take_delay_max = 40;
    never_take = '0;
    read_delay_max = 30;
    ready_percent = 70;
    clear_per_100k = 0;
    toggle_per_100k = 0;
    held_toggle_percent = 0;
    stop_per_1k = 0;
    done_lag_max = 2 * BF_CYCLES;
    overlap_reads = $urandom_range(1);
    race_take = 1'b0;
    race_read = 1'b0;
    exact_lag = 1'b0;
    case (test_name)
      "t1": word_bytes_class = 1;
      "t2": word_bytes_class = 2;
      "t4": word_bytes_class = 4;
      "t5": word_bytes_class = 5;
      "t8": word_bytes_class = 8;
      "t10": word_bytes_class = 10;
      "t16": word_bytes_class = 16;
      "full": begin
        ns_density   = 100;
        all_quarters = 1'b1;
      end
      "partial": ns_density = 5;
      "coincide": begin
        coincide = 1'b1;
        all_quarters = 1'b1;
        ns_density = 100;
        ready_percent = 100;
      end
      "faults": begin
        bad_per_10k  = 25;
        jump_per_10k = 25;
        sync_per_10k = 10;
        run_cycles   = 10 * HYPER_CYCLES;
      end
      "late_pick": begin
        all_quarters = 1'b1;
        take_delay_max = QUARTER_CYCLES + QUARTER_CYCLES / 4;
        never_take = 4'b0100;
        run_cycles = 10 * HYPER_CYCLES;
      end
      "slow_read": begin
        all_quarters = 1'b1;
        read_delay_max = 2 * QUARTER_CYCLES;
        ready_percent = 20;
        run_cycles = 10 * HYPER_CYCLES;
      end
      "races": begin
        all_quarters = 1'b1;
        race_take = 1'b1;
        race_read = 1'b1;
        exact_lag = 1'b1;
        take_delay_max = QUARTER_CYCLES;
        run_cycles = 12 * HYPER_CYCLES;
      end
      "ul_reset": begin
        clear_per_100k = 6;
        take_delay_max = 3000;
        read_delay_max = 3000;
        run_cycles = 12 * HYPER_CYCLES;
      end
      "port_toggle": begin
        toggle_per_100k = 4;
        run_cycles = 12 * HYPER_CYCLES;
      end
      "held_toggle": begin
        held_toggle_percent = 50;
        read_delay_max = 3 * BF_CYCLES;
        ready_percent = 40;
        run_cycles = 12 * HYPER_CYCLES;
      end
      "ul_stop": begin
        stop_per_1k  = 2;
        bad_per_10k  = 10;
        all_quarters = 1'b1;
        run_cycles   = 12 * HYPER_CYCLES;
      end
      "random": begin
        ns_density = $urandom_range(100, 1);
        all_quarters = $urandom_range(1);
        coincide = ($urandom_range(3) == 0);
        bad_per_10k = $urandom_range(6);
        jump_per_10k = $urandom_range(6);
        sync_per_10k = $urandom_range(4);
        take_delay_max = $urandom_range(2 * QUARTER_CYCLES);
        never_take = 4'($urandom_range(15)) & 4'($urandom_range(15)) & 4'($urandom_range(15));
        read_delay_max = $urandom_range(QUARTER_CYCLES);
        ready_percent = $urandom_range(100, 10);
        clear_per_100k = $urandom_range(4);
        toggle_per_100k = $urandom_range(3);
        run_cycles = 12 * HYPER_CYCLES;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "t1";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_knobs();

    cycle = 0;
    errors = 0;
    ul_stop = 1'b0;
    ul_clear = 1'b0;
    taken = '0;
    rd_valid = 1'b0;
    rd_port = '0;
    data_ready = 1'b0;
    cw_valid = '0;
    cw_word = '0;
    done_valid = '0;
    done = '0;
    port_up = '0;
    stimulus_on = 1'b1;
    stop_left = 0;
    clear_left = 0;
    held_toggles = 0;
    stop_drops = 0;
    take_turn = 0;
    reading = null;
    requesting = 1'b0;
    read_wait = 0;
    seen_global = 0;
    race_takes = 0;
    race_reads = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      word_track[port] = new();
      done_track[port] = new();
      phase[port] = coincide ? 7 : $urandom_range(BF_CYCLES - 1);
      bf_z[port] = $urandom_range(Z_COUNT - 1);
      bf_x[port] = $urandom_range(255);
      bf_rfn[port] = $urandom_range(4095);
      last_done[port] = 0;
      model_seq[port] = 0;
      expect_drops[port] = 0;
      seen_drops[port] = 0;
      sent[port] = 0;
      read_count[port] = 0;
      off_left[port] = 0;
      off_request[port] = 1'b0;
      due_wait[port] = 0;
      take_delay[port] = never_take[port] ? NEVER : $urandom_range(take_delay_max);
      configure_port(port);
    end

    // Random state before reset, as after power-up
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    for (int unsigned port = 0; port < NUM_PORTS; port++) set_port(port, 1'b1);

    repeat (run_cycles) step(1'b1);

    // Drain: the link stays up without faults until every due message has been taken and read
    ul_stop = 1'b0;
    ul_clear = 1'b0;
    stop_left = 0;
    clear_left = 0;
    held_toggle_percent = 0;
    stop_per_1k = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (off_left[port] != 0 || off_request[port]) begin
        off_left[port] = 0;
        off_request[port] = 1'b0;
        configure_port(port);
        set_port(port, 1'b1);
      end
    end
    bad_per_10k = 0;
    jump_per_10k = 0;
    sync_per_10k = 0;
    never_take = '0;
    race_take = 1'b0;
    race_read = 1'b0;
    take_delay_max = 20;
    read_delay_max = 20;
    ready_percent = 100;
    for (int unsigned port = 0; port < NUM_PORTS; port++) take_delay[port] = 0;
    repeat (2 * BF_CYCLES) step(1'b0);
    stimulus_on = 1'b0;
    read_wait   = 0;
    repeat (4 * BF_CYCLES) step(1'b0);
    for (int unsigned wait_cycles = 0; wait_cycles < QUARTER_CYCLES; wait_cycles++) begin
      if ((due == '0) && (read_queue.size() == 0) && (reading == null)) break;
      step(1'b0);
    end

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      foreach (staged[port][i]) begin
        if (staged[port][i].state != MSG_COLLECT) begin
          report($sformatf(
                 "port %0d message z %0d x %0d left %0s",
                 port,
                 staged[port][i].z,
                 64 * staged[port][i].xs,
                 staged[port][i].state.name()
                 ));
        end
      end
      if (seen_drops[port] != expect_drops[port]) begin
        report(
            $sformatf(
            "port %0d counted %0d drops, expected %0d", port, seen_drops[port], expect_drops[port]
            ));
      end
      if (due[port]) report($sformatf("port %0d still due", port));
      $display("port %0d: option %0d, %0d subchannels, XS %b, %0d sent, %0d read, %0d dropped",
               port, port_cfg[port].option, selected_count(port), cw_cfg[port].xs_select,
               sent[port], read_count[port], expect_drops[port]);
    end
    if ((read_queue.size() != 0) || (reading != null)) report("reads left over");
    $display("%0d picks and %0d read ends in a cycle where a quarter of the port began",
             race_takes, race_reads);
    $display("%0d ports turned off and on between a pick and its read", held_toggles);
    $display("%0d drops in the stop window of an uplink reset, not counted", stop_drops);
    if ((test_name == "held_toggle") && (held_toggles == 0))
      report("no port went off after a pick");
    if ((test_name == "ul_stop") && (stop_drops == 0)) report("no quarter ended in a stop window");
    if (seen_global != seen_drops[0] + seen_drops[1] + seen_drops[2] + seen_drops[3]) begin
      report("global and port drop events differ");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
