module tb;
  import hfh_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned QUIET = 10;  // cycles without a BF start after a header is offered
  localparam int EDGE_BEFORE = 6;  // header offsets around a BF start, in cycles
  localparam int EDGE_AFTER = 8;
  localparam int unsigned LOST_DELAY = 12;  // cycles from a quarter's begin to its LOST event
  localparam int unsigned DISCARD_DELAY = 12;  // extra cycles for the LOST events of a renumbering
  localparam int unsigned STRAY_LIMIT = 20;  // cycles a stray beat may wait to be taken
  localparam longint BF_PER_HF = 256;
  localparam longint BF_PER_QUARTER = 64;
  localparam real LINE_BYTES = 50.0e9 / 8.0 / 334.08e6;  // a 50 Gb/s MAC per cycle

  typedef enum int {
    S_OK,
    S_UNKNOWN,
    S_FORMAT,
    S_LATE,
    S_EARLY,
    S_DUPLICATE
  } status_e;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint                          cycle = 0;

  // DUT SIGNALS
  hfh_cw_cfg_t     [NUM_PORTS-1:0] cw_cfg;
  hfh_port_cfg_t   [NUM_PORTS-1:0] port_cfg;
  logic                            dl_clear;
  hfh_port_time_t  [NUM_PORTS-1:0] port_time;
  logic            [NUM_PORTS-1:0] renumber;
  logic                            cw_valid;
  logic                            cw_ready;
  hfh_cw_rx_beat_t                 cw_beat;
  logic                            frame_valid;
  logic                            frame_good;
  hfh_cw_tx_t      [NUM_PORTS-1:0] tm_cw;
  hfh_global_evt_t                 evt;

  hfh_cw_tunnel_dl u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_cw_cfg      (cw_cfg),
      .regs_port_cfg    (port_cfg),
      .regs_dl_clear    (dl_clear),
      .tim_tx_port_time (port_time),
      .tim_tx_renumber  (renumber),
      .rp_tn_cw_valid   (cw_valid),
      .tn_rp_cw_ready   (cw_ready),
      .rp_tn_cw         (cw_beat),
      .rp_tn_frame_valid(frame_valid),
      .rp_tn_frame_good (frame_good),
      .tn_tm_cw         (tm_cw),
      .tn_regs_dl_evt   (evt)
  );

  // MESSAGES
  class tb_msg;
    logic [7:0] flow;
    logic [15:0] seq;
    longint a;  // first BF, counted from BF 0 of radio frame 0
    logic [7:0] rfn;
    logic [7:0] z;
    logic [7:0] x;
    logic [7:0] format;
    logic [7:0] n_log2;
    int unsigned size;  // payload size field
    byte unsigned data[$];
    bit dropped;
    int unsigned keep_beats;
    status_e status;
    bit frame_first;

    function tb_msg copy();
      tb_msg m;
      m = new;
      m.flow = flow;
      m.seq = seq;
      m.a = a;
      m.rfn = rfn;
      m.z = z;
      m.x = x;
      m.format = format;
      m.n_log2 = n_log2;
      m.size = size;
      m.data = data;
      return m;
    endfunction
  endclass

  class tb_frame;
    tb_msg msgs[$];
    bit good;
    longint not_before;  // first cycle its first header may be offered
  endclass

  typedef struct {
    hfh_cw_rx_beat_t beat;
    tb_msg msg;  // set on the first beat of a message
  } beat_t;

  // A beat without a message start, offered between frames
  typedef struct {
    hfh_cw_rx_beat_t beat;
    bit aim;  // offered at the given offset from a BF start of the port
    int unsigned port;
    int offset;
  } stray_t;

  // TEST KNOBS
  int unsigned gap_pct = 20;
  int unsigned late_pct = 0;
  int unsigned early_pct = 0;
  int unsigned dup_pct = 0;
  int unsigned format_pct = 0;
  int unsigned unknown_pct = 0;
  int unsigned drop_pct = 0;
  int unsigned bad_pct = 0;
  int unsigned jump_pct = 0;
  int unsigned reorder_pct = 0;
  int unsigned wild_pct = 0;
  int unsigned skip_pct = 0;
  int unsigned max_msgs = 64;
  bit anywhere = 0;  // headers are offered whatever the BF starts nearby

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // POSITIONS
  function automatic logic [7:0] pos_x(longint n);
    return 8'(n % BF_PER_HF);
  endfunction

  function automatic logic [7:0] pos_z(longint n);
    return 8'((n / BF_PER_HF) % 150);
  endfunction

  function automatic logic [11:0] pos_rfn(longint n);
    return 12'((n / BF_PER_HF / 150) % 4096);
  endfunction

  // Control word bytes per BF by line-rate option, 11 is option 7A
  function automatic int unsigned tcw_bytes(int unsigned option);
    case (option)
      1: return 1;
      2: return 2;
      3: return 4;
      4: return 5;
      5: return 8;
      6: return 10;
      default: return 16;
    endcase
  endfunction

  // CONFIGURATION
  // The model reads the configuration at the tunnel's inputs, the test sets it here.
  int unsigned set_option[NUM_PORTS];
  bit [63:0] set_ns[NUM_PORTS];
  bit [3:0] set_xs[NUM_PORTS];
  int unsigned set_window[NUM_PORTS];
  bit set_enable[NUM_PORTS];

  function automatic bit active(int unsigned port);
    return cw_cfg[port].active;
  endfunction

  function automatic int unsigned option(int unsigned port);
    return port_cfg[port].option;
  endfunction

  function automatic bit ns_sel(int unsigned port, int unsigned ns);
    return cw_cfg[port].ns_select[ns];
  endfunction

  function automatic bit xs_sel(int unsigned port, int unsigned xs);
    return cw_cfg[port].xs_select[xs];
  endfunction

  function automatic int unsigned window(int unsigned port);
    return cw_cfg[port].seq_window;
  endfunction

  function automatic int unsigned selected(int unsigned port);
    return $countones(cw_cfg[port].ns_select);
  endfunction

  task automatic apply_cfg(int unsigned port);
    cw_cfg[port].active <= set_enable[port] && (set_ns[port] != 0) && (set_xs[port] != 0);
    cw_cfg[port].ns_select <= set_ns[port];
    cw_cfg[port].xs_select <= set_xs[port];
    cw_cfg[port].seq_window <= 16'(set_window[port]);
    port_cfg[port].enable <= set_enable[port];
    port_cfg[port].option <= 4'(set_option[port]);
  endtask

  // MODEL STATE
  int unsigned errors = 0;
  bit known[NUM_PORTS];
  longint c_pos[NUM_PORTS];
  bit prepared[NUM_PORTS];
  bit cleared[NUM_PORTS];  // downlink reset since the BF was prepared
  hfh_cw_tx_t expect_word[NUM_PORTS];
  bit playing[NUM_PORTS];
  byte unsigned play_data[NUM_PORTS][$];
  bit committed[NUM_PORTS][4];
  byte unsigned slot_data[NUM_PORTS][4][$];
  longint slot_quarter[NUM_PORTS][4];
  bit claimed[NUM_PORTS][4];
  bit seq_known[NUM_PORTS];
  logic [15:0] seq_last[NUM_PORTS];
  bit start_known[NUM_PORTS];
  logic [15:0] start_last[NUM_PORTS];
  int unsigned run[NUM_PORTS];
  longint lost_expect[NUM_PORTS][$];
  tb_msg pending[$];
  int unsigned counts[int];
  int unsigned played_words = 0;
  int unsigned accepted = 0;
  int unsigned restarts = 0;
  int unsigned discarded_slots = 0;
  real worst_backlog = 0.0;
  int unsigned accepted_start = 0;
  longint used_quarter[NUM_PORTS];

  // RATE WATCH
  // Cycles in which a message beat is offered and not taken, and the BF starts of
  // active ports, each of which may cost the header one cycle and the word reads two
  localparam int unsigned HEADER_STALLS = 2;  // per message
  localparam int unsigned BEGIN_STALLS = 3;  // per BF start of an active port
  localparam int unsigned READ_REACH = 8;  // cycles from a BF start to its last word read
  bit rate_watch = 0;
  int unsigned rate_stalls = 0;
  longint begin_cycles[$];

  always @(posedge clk) begin
    if (rate_watch && cw_valid && !cw_ready) rate_stalls++;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rst_n && port_time[port].bf_start && active(port) && !renumber[port]) begin
        begin_cycles.push_back(cycle);
      end
    end
    while (begin_cycles.size() != 0 && begin_cycles[0] + 1000 < cycle) void'(begin_cycles.pop_front());
  end

  function automatic int unsigned begins_between(longint first, longint last);
    int unsigned count;
    count = 0;
    foreach (begin_cycles[i]) count += (begin_cycles[i] >= first && begin_cycles[i] <= last);
    return count;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic void port_reset(int unsigned port);
    known[port] = 0;
    prepared[port] = 0;
    playing[port] = 0;
    for (int xs = 0; xs < 4; xs++) committed[port][xs] = 0;
  endfunction

  // Messages of a port whose tunnel is off are committed without an event. The commit walk
  // goes on meanwhile, so the next frame waits for it.
  int unsigned silent_drops = 0;

  function automatic void drop_silent(int unsigned port);
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].flow[5:0] == 6'(port) && pending[i].status != S_UNKNOWN) begin
        if (pending[i].frame_first && i + 1 < pending.size()) pending[i+1].frame_first = 1;
        pending.delete(i);
        silent_drops++;
        frame_done_cycle = cycle + 150;
      end
    end
  endfunction

  function automatic void model_clear();
    for (int port = 0; port < NUM_PORTS; port++) begin
      playing[port] = 0;
      seq_known[port] = 0;
      run[port] = 0;
      lost_expect[port].delete();
      for (int xs = 0; xs < 4; xs++) begin
        committed[port][xs] = 0;
        claimed[port][xs]   = 0;
      end
    end
    pending.delete();
  endfunction

  // Header checks, at the cycle the first beat is offered
  // First BF of a message from its header, the one nearest the port's position
  function automatic longint header_bf(tb_msg m);
    longint span = 256 * 150;
    longint here;
    longint base;
    longint best;
    here = (known[m.flow[1:0]] ? c_pos[m.flow[1:0]] : bf_next[m.flow[1:0]]) / BF_PER_HF;
    base = here - here % span + longint'(m.rfn) * 150 + longint'(m.z);
    best = base;
    if (base + span - here < here - best) best = base + span;
    if (here - (base - span) < best - here && best > here) best = base - span;
    return best * BF_PER_HF + longint'(m.x);
  endfunction

  // The flow and format checks take the configuration of the cycle after the header is
  // offered. Position checks take C as it stands in the first cycle from the one after that in
  // which no port begins a BF.
  function automatic void judge_fields(tb_msg m);
    int unsigned port;
    int unsigned xs;
    int unsigned t;
    port = m.flow[1:0];
    xs = m.x / 64;
    t = tcw_bytes(option(port));
    if (m.flow[5:0] > 3 || !active(port)) begin
      m.status = S_UNKNOWN;
    end else if (m.flow[7:6] != 0 || m.format != 8'(t) || m.n_log2 != 6 || m.size != 8 + selected(
            port
        ) * t || m.x % 64 != 0 || !xs_sel(
            port, xs
        ) || m.z >= 150) begin
      m.status = S_FORMAT;
    end else begin
      m.status = S_OK;
    end
  endfunction

  function automatic void judge_header(tb_msg m);
    int unsigned port;
    int unsigned xs;
    port = m.flow[1:0];
    xs   = m.x / 64;
    if (m.status != S_OK) begin
      return;
    end else if (known[port] && header_bf(m) < c_pos[port]) begin
      m.status = S_LATE;
    end else if (!known[port] || (header_bf(
            m
        ) / BF_PER_QUARTER - c_pos[port] / BF_PER_QUARTER >= 4)) begin
      m.status = S_EARLY;
    end else if (committed[port][xs] || claimed[port][xs]) begin
      m.status = S_DUPLICATE;
    end else begin
      m.status = S_OK;
      claimed[port][xs] = 1;
    end
  endfunction

  function automatic int unsigned cw_id(int unsigned port, int unsigned kind);
    return 32 + 16 * port + kind;
  endfunction

  // Commit of one message, when the tunnel raises its event
  function automatic int expected_event(tb_msg m);
    int unsigned port;
    int unsigned xs;
    int signed d;
    bit window_fail;
    port = m.flow[1:0];
    xs   = m.x / 64;
    if (m.frame_first) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        start_known[p] = seq_known[p];
        start_last[p]  = seq_last[p];
      end
    end
    if (m.status == S_UNKNOWN) return 6;
    if (m.status == S_FORMAT) return cw_id(port, 7);
    d = int'($signed(16'(m.seq - start_last[port])));
    window_fail = start_known[port] && (window(port) != 0) &&
        !((d > -int'(window(port))) && (d <= int'(window(port))));
    if (window_fail && !(m.status == S_OK && run[port] == 3)) begin
      if (m.status == S_OK) run[port]++;
      return cw_id(port, 6);
    end
    if (m.status == S_LATE) return cw_id(port, 3);
    if (m.status == S_EARLY) return cw_id(port, 4);
    if (m.status == S_DUPLICATE) return cw_id(port, 5);
    run[port] = 0;
    if (!known[port] || header_bf(m) < c_pos[port]) return cw_id(port, 3);
    if (committed[port][xs]) return cw_id(port, 5);
    committed[port][xs] = 1;
    slot_data[port][xs] = m.data;
    slot_quarter[port][xs] = header_bf(m) / BF_PER_QUARTER;
    accepted++;
    if (window_fail) restarts++;
    if (window_fail || !seq_known[port] || $signed(16'(m.seq - seq_last[port])) > 0) begin
      seq_known[port] = 1;
      seq_last[port]  = m.seq;
    end
    return cw_id(port, 2);
  endfunction

  // Begin of BF n+1 at the start of BF n
  function automatic void begin_bf(int unsigned port, longint n);
    longint next;
    int unsigned x;
    int unsigned ns;
    int unsigned xs;
    bit tunneled;
    int unsigned t;
    int unsigned index;
    hfh_cw_tx_t word;
    next = n + 1;
    x = pos_x(next);
    ns = x % 64;
    xs = x / 64;
    tunneled = (ns != 0) && ns_sel(port, ns) && xs_sel(port, xs);
    t = tcw_bytes(option(port));
    index = 0;
    word = '0;
    if (ns == 0) begin
      playing[port] = 0;
      if (xs_sel(port, xs) && !dl_clear) begin
        if (committed[port][xs]) begin
          playing[port]   = 1;
          play_data[port] = slot_data[port][xs];
          if (slot_quarter[port][xs] != next / BF_PER_QUARTER) begin
            fail($sformatf(
                 "port %0d slot %0d holds quarter %0d, plays %0d",
                 port,
                 xs,
                 slot_quarter[port][xs],
                 next / BF_PER_QUARTER
                 ));
          end
        end else begin
          lost_expect[port].push_back(cycle);
        end
      end
      committed[port][xs] = 0;
    end
    if (dl_clear) playing[port] = 0;
    word.valid = tunneled;
    word.z = pos_z(next);
    word.x = 8'(x);
    if (tunneled && playing[port]) begin
      for (int i = 1; i < ns; i++) index += ns_sel(port, i);
      for (int j = 0; j < t; j++) word.word[8*j+:8] = play_data[port][index*t+j];
      played_words++;
    end
    expect_word[port] = word;
    prepared[port] = 1;
    cleared[port] = 0;
    known[port] = 1;
    c_pos[port] = n + 2;
  endfunction

  // PORT TIMING
  longint bf_next[NUM_PORTS];
  longint bf_now[NUM_PORTS];
  int unsigned until_start[NUM_PORTS];
  bit running = 0;
  bit jump_request[NUM_PORTS];
  longint jump_to[NUM_PORTS];
  int unsigned jump_delay[NUM_PORTS];

  // DRIVER STATE
  tb_frame frames[$];
  tb_msg frames_closing[$];
  beat_t beats[$];
  int unsigned beat_index = 0;
  bit frame_open = 0;
  bit release_now = 0;  // the reset ends in this cycle
  int unsigned offers_at_release = 0;
  bit frame_sent = 0;
  int unsigned pulse_wait = 0;
  bit current_good = 0;
  longint frame_done_cycle = 0;

  bit clear_armed = 0;
  int unsigned edge_clears = 0;
  tb_msg judging = null;
  longint judge_offer = 0;
  longint current_not_before = 0;
  int unsigned early_flips = 0;
  int unsigned edge_offers[NUM_PORTS][int];

  stray_t strays[$];
  bit stray_on = 0;  // the beat on the input is a stray one
  longint stray_since = 0;
  int unsigned strays_offered = 0;
  int unsigned strays_taken = 0;
  int unsigned stray_offsets[int];

  // Cycles from the port's nearest BF start to the beat offered next
  function automatic int start_offset(int unsigned port);
    int offset;
    offset = int'(until_start[port]) + 1;
    if (offset > 43) offset -= 87;
    return -offset;
  endfunction

  // The unit has no frame on its input, none ending and no commit walk
  function automatic bit stray_window();
    return rst_n && !dl_clear && !release_now && judging == null && pending.size() == 0
        && cycle - frame_done_cycle > 4;
  endfunction

  function automatic bit quiet();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (jump_request[port]) return 0;
      if (running && (until_start[port] < QUIET || until_start[port] == 86)) return 0;
    end
    return 1;
  endfunction

  function automatic void load_frame(tb_frame fr);
    beats.delete();
    foreach (fr.msgs[i]) begin
      tb_msg m;
      int unsigned length;
      int unsigned count;
      m = fr.msgs[i];
      length = m.data.size();
      count = (length == 0) ? 1 : (length + 31) / 32;
      if (m.dropped) count = m.keep_beats;
      for (int b = 0; b < count; b++) begin
        beat_t entry;
        entry.beat = '0;
        entry.beat.first = (b == 0);
        entry.beat.last = (b == count - 1);
        entry.beat.dropped = m.dropped && (b == count - 1);
        entry.beat.hdr = (b == 0) ?
        '{
            flow : m.flow,
            seq: m.seq,
            rfn: m.rfn,
            z: m.z,
            x: m.x,
            format: m.format,
            n_log2: m.n_log2,
            payload_size: 16'(m.size)
        }
        : hfh_cw_hdr_t'(80'({$urandom, $urandom, $urandom}));
        entry.beat.nbytes = 6'((32 * (b + 1) <= length) ? 32 : (length > 32 * b) ? length - 32 * b : 0);
        for (int i = 0; i < 32; i++) begin
          entry.beat.data[8*i+:8] = (32 * b + i < length) ? m.data[32*b+i] : 8'($urandom);
        end
        entry.msg = (b == 0) ? m : null;
        beats.push_back(entry);
      end
    end
    current_good = fr.good;
    current_not_before = fr.not_before;
    beat_index = 0;
  endfunction

  // EVERY CYCLE: MODEL, THEN TIMING, THEN MESSAGES
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model_clear();
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_reset(port);
        seq_known[port] = 0;
      end
    end else begin
      // Events of the cycle before
      if (evt.valid) begin
        int id;
        id = int'(evt.id);
        counts[id] = counts.exists(id) ? counts[id] + 1 : 1;
        if (id >= 32 && (id % 16) == 8) begin
          int unsigned port;
          port = (id - 32) / 16;
          if (lost_expect[port].size() == 0) begin
            fail($sformatf("unexpected LOST on port %0d", port));
          end else begin
            void'(lost_expect[port].pop_front());
          end
        end else if (pending.size() == 0) begin
          fail($sformatf("unexpected event %0d", id));
        end else begin
          tb_msg m;
          int want;
          m = pending.pop_front();
          want = expected_event(m);
          if (want != id) begin
            fail($sformatf(
                 "event %0d, expected %0d (flow %0h seq %0d a %0d status %s)",
                 id,
                 want,
                 m.flow,
                 m.seq,
                 m.a,
                 m.status.name()
                 ));
          end
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (lost_expect[port].size() != 0 && cycle - lost_expect[port][0] > longint'(LOST_DELAY)) begin
          fail($sformatf("LOST of port %0d missing", port));
          void'(lost_expect[port].pop_front());
        end
      end

      if (dl_clear) begin
        model_clear();
      end

      // Frame end
      if (frame_valid && !dl_clear) begin
        if (frame_good) begin
          bit first;
          first = 1;
          foreach (frames_closing[i]) begin
            if (!frames_closing[i].dropped) begin
              frames_closing[i].frame_first = first;
              first = 0;
              pending.push_back(frames_closing[i]);
            end
          end
        end
        frames_closing.delete();
        for (int port = 0; port < NUM_PORTS; port++) begin
          for (int xs = 0; xs < 4; xs++) claimed[port][xs] = 0;
        end
      end

      // Header judgment
      if (dl_clear) begin
        judging = null;
      end else if (judging != null) begin
        bit begins;
        begins = 0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          begins |= port_time[port].bf_start && active(port) && !renumber[port];
        end
        if (cycle == judge_offer + 1) begin
          judge_fields(judging);
        end else if (cycle >= judge_offer + 2 && !begins) begin
          judge_header(judging);
          judging = null;
        end
      end

      // BF starts
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!active(port)) begin
          seq_known[port] = 0;
          run[port] = 0;
          drop_silent(port);
        end
        // Slots committed before a renumbering each count LOST once
        if (active(port) && renumber[port] && !dl_clear) begin
          for (int xs = 0; xs < 4; xs++) begin
            if (committed[port][xs]) begin
              lost_expect[port].push_back(cycle + DISCARD_DELAY);
              discarded_slots++;
            end
          end
        end
        if (!active(port) || renumber[port]) begin
          port_reset(port);
        end else if (port_time[port].bf_start) begin
          if (cleared[port] || dl_clear) expect_word[port].word = '0;
          if (prepared[port] && (tm_cw[port] != expect_word[port])) begin
            fail($sformatf(
                 "port %0d BF x %0d: word %h, expected %h",
                 port,
                 port_time[port].x,
                 tm_cw[port],
                 expect_word[port]
                 ));
          end
          begin_bf(port, bf_now[port]);
        end
      end
      // Words already prepared are zero from the cycle after a downlink reset starts
      if (dl_clear) begin
        for (int port = 0; port < NUM_PORTS; port++) cleared[port] = 1;
      end
    end

    // Timing of the next cycle
    for (int port = 0; port < NUM_PORTS; port++) begin
      renumber[port] <= 1'b0;
      if (running && jump_request[port]) begin
        renumber[port] <= 1'b1;
        jump_request[port] = 0;
        bf_next[port] = jump_to[port];
        until_start[port] = jump_delay[port];
      end
      if (running && until_start[port] == 0) begin
        // A downlink reset armed by the test starts with a BF that carries tunneled bytes
        if (clear_armed && !dl_clear && !jump_request[port] && active(
                port
            ) && prepared[port] && expect_word[port].valid && (expect_word[port].word != '0)) begin
          dl_clear <= 1'b1;
          clear_armed = 0;
          edge_clears++;
        end
        port_time[port] <= '{
            bf_start: 1'b1,
            rfn: pos_rfn(bf_next[port]),
            z: pos_z(bf_next[port]),
            x: pos_x(bf_next[port])
        };
        bf_now[port] = bf_next[port];
        bf_next[port]++;
        until_start[port] = 86;
      end else begin
        port_time[port].bf_start <= 1'b0;
        if (running) until_start[port]--;
      end
    end

    // Message beats
    frame_valid <= 1'b0;
    if ((!rst_n || dl_clear) && !release_now) begin
      cw_valid <= 1'b0;
      judging  = null;
      stray_on = 0;
      strays.delete();
      if (frame_open) begin
        frame_open = 0;
        frames_closing.delete();
      end
    end else begin
      if (cw_valid && cw_ready && stray_on) begin
        stray_on = 0;
        strays_taken++;
      end else if (cw_valid && cw_ready) begin
        beat_index++;
        if (beat_index == beats.size()) begin
          frame_sent = 1;
          pulse_wait = $urandom_range(3);
        end
      end
      if (frame_open && frame_sent) begin
        cw_valid <= 1'b0;
        if (pulse_wait == 0) begin
          frame_valid <= 1'b1;
          frame_good  <= current_good;
          frame_open = 0;
          frame_sent = 0;
          frame_done_cycle = cycle;
        end else begin
          pulse_wait--;
        end
      end else begin
        bit loaded;
        loaded = 0;
        if (!frame_open && stray_on) begin
          // The test ends here, because the beat can't be withdrawn and the parser would stall
          if (cycle - stray_since >= STRAY_LIMIT) begin
            fail($sformatf("stray beat offered at cycle %0d not taken", stray_since));
            $display("TEST FAILED: stray beat not taken within %0d cycles", STRAY_LIMIT);
            $finish;
          end
        end else if (!frame_open && strays.size() != 0) begin
          bit placed;
          placed = !strays[0].aim || (start_offset(strays[0].port) == strays[0].offset);
          cw_valid <= 1'b0;
          if (stray_window() && placed && !chance(gap_pct)) begin
            stray_t next;
            next = strays.pop_front();
            cw_valid <= 1'b1;
            cw_beat  <= next.beat;
            stray_on = 1;
            stray_since = cycle + 1;
            strays_offered++;
            if (next.aim) begin
              stray_offsets[next.offset] = stray_offsets.exists(next.offset) ?
                  stray_offsets[next.offset] + 1 : 1;
            end
          end
        end else if (!frame_open) begin
          cw_valid <= 1'b0;
          if (frames.size() != 0 && pending.size() == 0 && cycle - frame_done_cycle > 4) begin
            tb_frame fr;
            loaded = 1;
            fr = frames.pop_front();
            load_frame(fr);
            frames_closing = fr.msgs;
            frame_open = 1;
            frame_sent = (beats.size() == 0);
            pulse_wait = 0;
          end
        end
        // A frame loaded as a reset ends offers its first beat at once. Otherwise it
        // waits a cycle, so that the test's configuration writes are seen first.
        if (frame_open && !frame_sent && !(cw_valid && !cw_ready) && (!loaded || release_now)) begin
          beat_t next;
          next = beats[beat_index];
          if (chance(
                  gap_pct
              ) || (next.msg != null && !anywhere && !quiet()) ||
                  (beat_index == 0 && cycle + 1 < current_not_before)) begin
            cw_valid <= 1'b0;
          end else begin
            cw_valid <= 1'b1;
            cw_beat  <= next.beat;
            if (next.msg != null) begin
              judging = next.msg;
              judge_offer = cycle + 1;
              for (int port = 0; port < NUM_PORTS; port++) begin
                int offset;
                offset = int'(until_start[port]) + 1;
                if (offset > 43) offset -= 87;
                offset = -offset;
                if (offset >= -EDGE_BEFORE && offset <= EDGE_AFTER) begin
                  edge_offers[port][offset] = edge_offers[port].exists(offset) ?
                      edge_offers[port][offset] + 1 : 1;
                end
              end
            end
            if (release_now) offers_at_release++;
          end
        end
      end
    end
  end

  // GENERATOR
  longint next_quarter[NUM_PORTS];
  logic [15:0] seq_next[NUM_PORTS];
  tb_msg history[NUM_PORTS][$];

  function automatic tb_msg make_msg(int unsigned port, longint a);
    tb_msg m;
    int unsigned t;
    m = new;
    t = tcw_bytes(option(port));
    m.flow = 8'(port);
    m.seq = seq_next[port];
    seq_next[port]++;
    m.a = a;
    m.rfn = pos_rfn(a) [7:0];
    m.z = pos_z(a);
    m.x = pos_x(a);
    m.format = 8'(t);
    m.n_log2 = 8'd6;
    m.size = 8 + selected(port) * t;
    for (int i = 0; i < selected(port) * t; i++) m.data.push_back(8'($urandom));
    return m;
  endfunction

  function automatic void corrupt(tb_msg m);
    case ($urandom_range(
        7
    ))
      0: m.flow[7:6] = 2'($urandom_range(3, 1));
      1: m.format = m.format ^ 8'($urandom_range(255, 1));
      2: m.n_log2 = 8'($urandom_range(5));
      3: m.x = m.x + 8'($urandom_range(63, 1));
      4: m.z = 8'($urandom_range(255, 150));
      5: begin
        int unsigned size;
        size = $urandom_range(60);
        if (size == m.size) size++;
        m.size = size;
        m.data.delete();
        for (int i = 8; i < size; i++) m.data.push_back(8'($urandom));
      end
      6: m.x = {~m.x[7:6] & 2'($urandom), m.x[5:0]};
      default: m.data.push_back(8'($urandom));
    endcase
    if (m.data.size() != m.size - 8 && m.size >= 8) m.size = m.data.size() + 8;
  endfunction

  function automatic longint quarter_start(longint quarter);
    return quarter * BF_PER_QUARTER;
  endfunction

  // A quarter from first to last whose Xs is selected, first when there is none
  function automatic longint pick_quarter(int unsigned port, longint first, longint last);
    longint choices[$];
    for (longint quarter = first; quarter <= last; quarter++) begin
      if (xs_sel(port, quarter % 4)) choices.push_back(quarter);
    end
    if (choices.size() == 0) return first;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic tb_frame build_frame();
    tb_frame fr;
    int unsigned order[$];
    fr = new;
    fr.good = !chance(bad_pct);
    for (int port = 0; port < NUM_PORTS; port++) order.push_back(port);
    order.shuffle();
    foreach (order[k]) begin
      int unsigned port;
      longint now_quarter;
      longint first_quarter;
      port = order[k];
      if (!active(port)) begin
        if (chance(unknown_pct)) begin
          tb_msg m;
          m = new;
          m.flow = 8'(port);
          m.seq = 16'($urandom);
          m.size = 8 + $urandom_range(40);
          for (int i = 8; i < m.size; i++) m.data.push_back(8'($urandom));
          fr.msgs.push_back(m);
        end
        continue;
      end
      if (!known[port]) begin
        if (chance(30)) fr.msgs.push_back(make_msg(port, quarter_start(bf_next[port] / 64 + 2)));
        continue;
      end
      now_quarter   = c_pos[port] / BF_PER_QUARTER;
      first_quarter = (c_pos[port] % BF_PER_QUARTER == 0) ? now_quarter : now_quarter + 1;
      if (next_quarter[port] < first_quarter) next_quarter[port] = first_quarter;
      // Regular stream, every selected quarter once, as soon as it is accepted
      while (next_quarter[port] <= now_quarter + 3 && fr.msgs.size() < max_msgs) begin
        if (xs_sel(port, next_quarter[port] % 4) && !chance(skip_pct)) begin
          tb_msg m;
          m = make_msg(port, quarter_start(next_quarter[port]));
          if (chance(jump_pct)) begin
            seq_next[port] += 16'($urandom_range(30000, 100));
            m.seq = seq_next[port];
            seq_next[port]++;
          end
          fr.msgs.push_back(m);
          history[port].push_back(m);
          if (history[port].size() > 8) void'(history[port].pop_front());
        end
        next_quarter[port]++;
      end
      if (chance(late_pct) && fr.msgs.size() < max_msgs) begin
        longint quarter;
        quarter = (c_pos[port] % BF_PER_QUARTER == 0) ? now_quarter - 1 : now_quarter;
        quarter = pick_quarter(port, quarter - 3, quarter);
        fr.msgs.push_back(make_msg(port, quarter_start(quarter)));
      end
      if (chance(early_pct) && fr.msgs.size() < max_msgs) begin
        fr.msgs.push_back(
            make_msg(port, quarter_start(pick_quarter(port, now_quarter + 4, now_quarter + 7))));
      end
      if (chance(wild_pct) && fr.msgs.size() < max_msgs) begin
        fr.msgs.push_back(
            make_msg(port, quarter_start(pick_quarter(port, now_quarter - 2, now_quarter + 6))));
      end
      if (chance(dup_pct) && history[port].size() != 0 && fr.msgs.size() < max_msgs) begin
        fr.msgs.push_back(history[port][$urandom_range(history[port].size()-1)].copy());
      end
      if (chance(format_pct) && fr.msgs.size() < max_msgs) begin
        tb_msg m;
        m = make_msg(port, quarter_start(now_quarter + 1 + $urandom_range(2)));
        corrupt(m);
        fr.msgs.push_back(m);
      end
      if (chance(unknown_pct) && fr.msgs.size() < max_msgs) begin
        tb_msg m;
        m = make_msg(port, quarter_start(now_quarter + 1));
        m.flow = 8'($urandom_range(63, 4));
        fr.msgs.push_back(m);
      end
    end
    if (chance(reorder_pct)) fr.msgs.shuffle();
    if (fr.msgs.size() != 0 && chance(drop_pct)) begin
      int unsigned index;
      tb_msg m;
      int unsigned length;
      int unsigned count;
      index = $urandom_range(fr.msgs.size() - 1);
      m = fr.msgs[index];
      length = m.data.size();
      count = (length == 0) ? 1 : (length + 31) / 32;
      while (fr.msgs.size() > index + 1) void'(fr.msgs.pop_back());
      m.dropped = 1;
      m.keep_beats = $urandom_range(count, 1);
    end
    return fr;
  endfunction

  // TEST SEQUENCE
  task automatic wait_idle();
    do @(posedge clk); while (frames.size() != 0 || frame_open || pending.size() != 0);
    repeat (20) @(posedge clk);
  endtask

  task automatic traffic(int unsigned frame_count, int unsigned spacing);
    for (int i = 0; i < frame_count; i++) begin
      tb_frame fr;
      while (frames.size() != 0) @(posedge clk);
      fr = build_frame();
      if (fr.msgs.size() != 0) frames.push_back(fr);
      repeat ($urandom_range(spacing, spacing / 4 + 1)) @(posedge clk);
    end
  endtask

  task automatic set_port(int unsigned port, int unsigned opt, bit enable);
    set_option[port] = opt;
    set_enable[port] = enable;
    set_ns[port] = {$urandom, $urandom} & ~64'd1;
    if (chance(30)) set_ns[port] = 64'd1 << $urandom_range(63, 1);
    if (chance(20)) set_ns[port] = ~64'd1;
    if (set_ns[port] == 0) set_ns[port] = 64'd2;
    set_xs[port] = 4'($urandom_range(15, 1));
    set_window[port] = chance(30) ? 0 : $urandom_range(64, 1);
    next_quarter[port] = 0;
    seq_next[port] = 16'($urandom);
    history[port].delete();
    apply_cfg(port);
  endtask

  // A frame waiting when a reset ends, so that its first beat is offered in the
  // first cycle after the reset
  task automatic release_with_frame(bit full);
    int unsigned saved_gap;
    tb_frame fr;
    fr = new;
    fr.good = 1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (active(port) && fr.msgs.size() == 0) begin
        fr.msgs.push_back(
            make_msg(
            port, quarter_start((known[port] ? c_pos[port] : bf_next[port]) / BF_PER_QUARTER + 2)));
      end
    end
    while (!quiet() || until_start_min() < QUIET + 2) @(posedge clk);
    saved_gap = gap_pct;
    gap_pct   = 0;
    if (fr.msgs.size() != 0) frames.push_front(fr);
    frame_done_cycle = 0;
    release_now <= 1'b1;
    @(posedge clk);
    release_now <= 1'b0;
    if (full) rst_n <= 1'b1;
    else dl_clear <= 1'b0;
    repeat (2) @(posedge clk);
    gap_pct = saved_gap;
  endtask

  function automatic int unsigned until_start_min();
    int unsigned least;
    least = 86;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (until_start[port] < least) least = until_start[port];
    end
    return least;
  endfunction

  // One to four beats with first clear, the first of them at an offset from a BF start
  task automatic add_strays(bit aim, int offset);
    int unsigned count;
    count = $urandom_range(4, 1);
    for (int i = 0; i < count; i++) begin
      stray_t entry;
      entry.beat = '0;
      entry.beat.hdr = hfh_cw_hdr_t'(80'({$urandom, $urandom, $urandom}));
      for (int b = 0; b < 32; b++) entry.beat.data[8*b+:8] = 8'($urandom);
      entry.beat.first = 1'b0;
      entry.beat.last = 1'($urandom);
      entry.beat.dropped = chance(20);
      entry.beat.nbytes = 6'($urandom_range(32));
      entry.aim = aim && (i == 0);
      entry.port = $urandom_range(NUM_PORTS - 1);
      entry.offset = offset;
      strays.push_back(entry);
    end
  endtask

  task automatic dl_reset(int unsigned length);
    dl_clear <= 1'b1;
    repeat (length) @(posedge clk);
    release_with_frame(1'b0);
  endtask

  task automatic jump(int unsigned port);
    jump_to[port] = bf_next[port] + longint'($urandom_range(20000)) - 10000;
    jump_delay[port] = $urandom_range(86);
    jump_request[port] = 1;
    next_quarter[port] = 0;
  endtask

  int unsigned options_used[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11};
  int unsigned off_events = 0;
  int unsigned mid_jumps = 0;
  int unsigned playing_jumps = 0;

  // Rounds of one frame holding a full message of every port at the option, back to back.
  // Every beat must be taken at once except for the stalls the rate watch allows. The
  // words of each round play while the next is received.
  task automatic burst(int unsigned opt, int unsigned rounds, output real worst_excess);
    anywhere = 1;
    gap_pct = 0;
    worst_excess = -1.0e9;
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_enable[port] = 0;
      apply_cfg(port);
    end
    repeat (2) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_port(port, opt, 1'b1);
      set_ns[port] = ~64'd1;
      set_xs[port] = 4'hF;
      set_window[port] = 0;
      used_quarter[port] = 0;
      apply_cfg(port);
    end
    accepted_start = accepted;
    for (int round = 0; round < rounds; round++) begin
      tb_frame fr;
      longint first_cycle;
      longint wire_bytes;
      int unsigned beat_count;
      int unsigned begins;
      int unsigned allowed;
      real line_cycles;
      real excess;
      wait_idle();
      for (int port = 0; port < NUM_PORTS; port++) begin
        while (!known[port] || c_pos[port] % BF_PER_QUARTER > 40
               || c_pos[port] / BF_PER_QUARTER < used_quarter[port]) begin
          @(posedge clk);
        end
      end
      fr = new;
      fr.good = 1;
      wire_bytes = 14 + 24;
      beat_count = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        used_quarter[port] = c_pos[port] / BF_PER_QUARTER + 1;
        fr.msgs.push_back(make_msg(port, quarter_start(used_quarter[port] + 1)));
        wire_bytes += 4 + fr.msgs[port].size + ((port < NUM_PORTS - 1) ? (4 - fr.msgs[port].size % 4) % 4 : 0);
        beat_count += (fr.msgs[port].data.size() + 31) / 32;
      end
      frames.push_back(fr);
      while (!frame_open) @(posedge clk);
      first_cycle = cycle;
      rate_stalls = 0;
      rate_watch = 1;
      while (!frame_sent && frame_open) @(posedge clk);
      rate_watch = 0;
      begins = begins_between(first_cycle - READ_REACH, cycle);
      allowed = HEADER_STALLS * NUM_PORTS + BEGIN_STALLS * begins;
      line_cycles = real'(wire_bytes) / LINE_BYTES;
      excess = real'(cycle - first_cycle) - line_cycles;
      if (excess > worst_excess) worst_excess = excess;
      if (excess * LINE_BYTES > worst_backlog) worst_backlog = excess * LINE_BYTES;
      $display(
          "option %0d: %0d beats of four messages taken in %0d cycles with %0d stalls (%0d allowed for %0d BF starts), %.1f cycles on the wire",
          opt, beat_count, cycle - first_cycle, rate_stalls, allowed, begins, line_cycles);
      if (rate_stalls > allowed) begin
        fail($sformatf("%0d cycles without a beat taken, %0d allowed", rate_stalls, allowed));
      end
    end
    wait_idle();
    if (accepted - accepted_start != NUM_PORTS * rounds) begin
      fail($sformatf("%0d of %0d burst messages accepted", accepted - accepted_start,
                     NUM_PORTS * rounds));
    end
  endtask

  // Every quarter of every port selected, so that words play in most BFs
  task automatic all_selected();
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_enable[port] = 0;
      apply_cfg(port);
    end
    repeat (2) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_port(port, set_option[port], 1'b1);
      set_xs[port] = 4'hF;
      if (set_ns[port] == 64'd2) set_ns[port] = ~64'd1;
      apply_cfg(port);
    end
    repeat (2) @(posedge clk);
  endtask

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("TEST=%s", name)) name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    dl_clear    = 1'b0;
    cw_valid    = 1'b0;
    cw_beat     = '0;
    frame_valid = 1'b0;
    frame_good  = 1'b0;
    renumber    = '0;
    port_time   = '0;
    cw_cfg      = '0;
    port_cfg    = '0;
    options_used.shuffle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      longint start;
      start = (longint'(4094) * 150 + 148) * BF_PER_HF + $urandom_range(4 * BF_PER_HF);
      bf_next[port] = start + $urandom_range(3000);
      until_start[port] = $urandom_range(86);
      jump_request[port] = 0;
      set_port(port, options_used[port], 1'b1);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    running = 1;
    repeat (200) @(posedge clk);

    for (int port = 0; port < NUM_PORTS; port++) begin
      $display("port %0d: option %0d ns %h xs %b window %0d", port, set_option[port], set_ns[port],
               set_xs[port], set_window[port]);
    end

    case (name)
      "basic": begin
        traffic(600, 300);
      end
      "each_t": begin
        // Every line-rate option on every port, reconfigured while disabled
        for (int round = 0; round < 3; round++) begin
          for (int port = 0; port < NUM_PORTS; port++) begin
            set_enable[port] = 0;
            apply_cfg(port);
          end
          repeat (20) @(posedge clk);
          for (int port = 0; port < NUM_PORTS; port++) begin
            set_port(port, options_used[(4*round+port)%options_used.size()], 1'b1);
          end
          traffic(60, 400);
          wait_idle();
        end
      end
      "reorder": begin
        reorder_pct = 70;
        dup_pct = 30;
        wild_pct = 40;
        skip_pct = 20;
        traffic(200, 250);
      end
      "boundary": begin
        // Right after C passes a quarter's first BF: a message for that quarter (late by
        // one BF, or accepted at the last moment), and messages three and four quarters
        // ahead (at the early limit and one quarter beyond)
        for (int i = 0; i < 80; i++) begin
          int unsigned port;
          bit found;
          tb_frame fr;
          longint quarter;
          found = 0;
          while (!found) begin
            @(posedge clk);
            port = $urandom_range(NUM_PORTS - 1);
            found = active(port) && known[port] && (c_pos[port] % BF_PER_QUARTER <= 1) &&
                !frame_open && frames.size() == 0 && pending.size() == 0;
          end
          quarter = c_pos[port] / BF_PER_QUARTER;
          fr = new;
          fr.good = 1;
          if (xs_sel(port, quarter % 4)) fr.msgs.push_back(make_msg(port, quarter_start(quarter)));
          if (xs_sel(port, (quarter + 3) % 4) && chance(50)) begin
            fr.msgs.push_back(make_msg(port, quarter_start(quarter + 3)));
            next_quarter[port] = quarter + 4;
          end
          if (xs_sel(port, (quarter + 4) % 4) && chance(50)) begin
            fr.msgs.push_back(make_msg(port, quarter_start(quarter + 4)));
          end
          if (fr.msgs.size() != 0) frames.push_back(fr);
          repeat (20) @(posedge clk);
        end
      end
      "reset": begin
        dup_pct = 10;
        reorder_pct = 30;
        late_pct = 10;
        for (int i = 0; i < 8; i++) begin
          fork
            traffic(20, 250);
            begin
              repeat ($urandom_range(6000, 100)) @(posedge clk);
              rst_n <= 1'b0;
              repeat ($urandom_range(20, 1)) @(posedge clk);
              release_with_frame(1'b1);
            end
          join
        end
        // Long enough for messages accepted after the last reset to play
        traffic(100, 300);
      end
      "late_early": begin
        late_pct  = 40;
        early_pct = 40;
        traffic(200, 200);
      end
      "errors": begin
        format_pct  = 40;
        unknown_pct = 20;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (port == 0 || chance(30)) begin
            set_enable[port] = 0;
            apply_cfg(port);
            $display("port %0d disabled", port);
          end
        end
        traffic(150, 250);
      end
      "bad_frames": begin
        bad_pct = 40;
        dup_pct = 20;
        traffic(200, 250);
      end
      "window": begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          set_window[port] = $urandom_range(8, 1);
          apply_cfg(port);
        end
        jump_pct = 15;
        reorder_pct = 50;
        dup_pct = 20;
        bad_pct = 10;
        traffic(300, 200);
      end
      "dropped": begin
        drop_pct = 40;
        reorder_pct = 30;
        traffic(200, 250);
      end
      "full_frame": begin
        // Many messages in one frame, up to the 64 of a frame
        wild_pct = 100;
        dup_pct = 100;
        format_pct = 100;
        late_pct = 100;
        early_pct = 100;
        reorder_pct = 100;
        gap_pct = 0;
        for (int i = 0; i < 20; i++) begin
          tb_frame fr;
          fr = build_frame();
          while (fr.msgs.size() < 64) begin
            tb_msg m;
            m = make_msg($urandom_range(3), fr.msgs.size() == 0 ? 0 : fr.msgs[$].a);
            m.flow = 8'($urandom_range(63, 4));
            fr.msgs.push_back(m);
          end
          while (frames.size() != 0) @(posedge clk);
          frames.push_back(fr);
          repeat ($urandom_range(3000, 500)) @(posedge clk);
        end
      end
      "renumber": begin
        dup_pct = 10;
        for (int i = 0; i < 12; i++) begin
          traffic(15, 300);
          wait_idle();
          jump($urandom_range(3));
          repeat ($urandom_range(200)) @(posedge clk);
        end
        traffic(30, 300);
      end
      "renumber_lost": begin
        // Slots committed for the next quarters of a port, then the port renumbered
        all_selected();
        for (int i = 0; i < 12; i++) begin
          int unsigned port;
          tb_frame fr;
          longint quarter;
          port = i % NUM_PORTS;
          wait_idle();
          while (!known[port] || c_pos[port] % BF_PER_QUARTER > 40) @(posedge clk);
          quarter = c_pos[port] / BF_PER_QUARTER;
          fr = new;
          fr.good = 1;
          for (int ahead = 1; ahead <= 1 + i % 3; ahead++) begin
            fr.msgs.push_back(make_msg(port, quarter_start(quarter + ahead)));
          end
          frames.push_back(fr);
          wait_idle();
          if (i % 4 == 3) begin
            for (int other = 0; other < NUM_PORTS; other++) jump(other);
          end else begin
            jump(port);
          end
          repeat ($urandom_range(300, 100)) @(posedge clk);
        end
        traffic(20, 300);
      end
      "burst_rate": begin
        // One frame with a full message of every port at Tcw = 128 (63 words of 16 bytes),
        // offered back to back. The tunnel must take it within its wire time, so that a
        // 50 Gb/s MAC holds no backlog for it.
        real worst_hold;
        burst(7, 6, worst_hold);
        $display("METRIC cw_dl_burst_backlog_bytes=%0.f", worst_backlog);
        if (worst_hold > 0.0) fail($sformatf("frame held %.1f cycles beyond its wire time", worst_hold));
      end
      "line_rate": begin
        // Full messages of four option-1 ports (63 one-byte words), then the same at Tcw = 128,
        // then at 5 and 10 bytes, where played words cross row ends
        real worst_hold;
        burst(1, 6, worst_hold);
        $display("METRIC cw_dl_rate_t1_excess_cycles=%.1f", worst_hold);
        burst(7, 6, worst_hold);
        $display("METRIC cw_dl_rate_t16_excess_cycles=%.1f", worst_hold);
        burst(4, 3, worst_hold);
        burst(6, 3, worst_hold);
      end
      "bf_edges": begin
        // The first header of a frame is offered at each offset around the BF start of each
        // port that moves C into a new quarter. Its message lies four quarters ahead of C
        // before that start and three after it.
        anywhere = 1;
        gap_pct  = 0;
        for (int offset = -EDGE_BEFORE; offset <= EDGE_AFTER; offset++) begin
          for (int port = 0; port < NUM_PORTS; port++) begin
            longint  target;
            longint  start_cycle;
            longint  quarter;
            tb_frame fr;
            tb_msg   m;
            wait_idle();
            @(negedge clk);
            target = bf_next[port];
            while (target % BF_PER_QUARTER != BF_PER_QUARTER - 2 || !xs_sel(
                port, ((target + 1) / BF_PER_QUARTER) % 4
            ) || target < bf_next[port] + 1) begin
              target++;
            end
            start_cycle = cycle + 1 + longint'(until_start[port]) + 87 * (target - bf_next[port]);
            quarter = (target + 1) / BF_PER_QUARTER;
            fr = new;
            fr.good = 1;
            fr.not_before = start_cycle + offset;
            m = make_msg(port, quarter_start(quarter + 4));
            fr.msgs.push_back(m);
            if (xs_sel(port, (quarter + 1) % 4)) begin
              fr.msgs.push_back(make_msg(port, quarter_start(quarter + 1)));
            end
            frames.push_back(fr);
            wait_idle();
            if (m.status == S_OK) early_flips++;
          end
        end
        traffic(40, 300);
      end
      "dl_reset_edge": begin
        // Downlink resets that begin with a BF start carrying tunneled bytes
        all_selected();
        dup_pct = 10;
        for (int i = 0; i < 12; i++) begin
          fork
            traffic(20, 250);
            begin
              repeat ($urandom_range(3000, 500)) @(posedge clk);
              clear_armed = 1;
              while (clear_armed) @(posedge clk);
              repeat ($urandom_range(200, 1)) @(posedge clk);
              release_with_frame(1'b0);
            end
          join
        end
        traffic(100, 300);
      end
      "port_off": begin
        // A port turned off while frames with its messages are received and committed
        dup_pct = 10;
        reorder_pct = 30;
        for (int i = 0; i < 16; i++) begin
          int unsigned port;
          fork
            traffic(20, 150);
            begin
              repeat ($urandom_range(3000, 100)) @(posedge clk);
              // The port of a message whose header has been judged in the frame on the input
              port = $urandom_range(NUM_PORTS - 1);
              for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
                @(negedge clk);
                if (frame_open && beat_index != 0 && frames_closing.size() != 0
                    && frames_closing[0].flow[7:2] == '0) begin
                  port = frames_closing[0].flow[1:0];
                  if (lost_expect[port].size() == 0 && until_start[port] >= 12) break;
                end
              end
              set_enable[port] = 0;
              apply_cfg(port);
              off_events++;
              repeat ($urandom_range(400, 1)) @(posedge clk);
              while (frame_open || pending.size() != 0 || cycle < frame_done_cycle + 150) begin
                @(posedge clk);
              end
              set_port(port, options_used[$urandom_range(options_used.size()-1)], 1'b1);
            end
          join
        end
        traffic(100, 300);
      end
      "renumber_mid": begin
        // Renumberings in the middle of a quarter that plays, with messages in flight
        all_selected();
        dup_pct = 10;
        for (int i = 0; i < 16; i++) begin
          fork
            traffic(20, 200);
            begin
              int unsigned port;
              repeat ($urandom_range(4000, 500)) @(posedge clk);
              port = $urandom_range(NUM_PORTS - 1);
              for (int wait_cycles = 0; wait_cycles < 40000; wait_cycles++) begin
                @(negedge clk);
                if (c_pos[port] % BF_PER_QUARTER >= 8 && c_pos[port] % BF_PER_QUARTER <= 56
                    && (playing[port] || wait_cycles > 30000)) begin
                  break;
                end
              end
              if (playing[port]) playing_jumps++;
              jump_to[port] = (bf_next[port] / BF_PER_QUARTER + longint'($urandom_range(40)) - 20) *
                  BF_PER_QUARTER + longint'($urandom_range(50, 10));
              jump_delay[port] = $urandom_range(86);
              jump_request[port] = 1;
              next_quarter[port] = 0;
              mid_jumps++;
            end
          join
        end
        traffic(60, 300);
      end
      "stray_beat": begin
        // Beats without a message start while the unit waits between frames, among
        // ordinary traffic. Every stray beat must be taken and change nothing.
        late_pct = 10;
        early_pct = 10;
        dup_pct = 15;
        format_pct = 10;
        unknown_pct = 5;
        drop_pct = 10;
        bad_pct = 10;
        reorder_pct = 30;
        wild_pct = 20;
        fork
          traffic(150, 300);
          for (int i = 0; i < 60; i++) begin
            repeat ($urandom_range(1500, 20)) @(posedge clk);
            if (i % 4 == 3) add_strays(1'b0, 0);
            else add_strays(1'b1, -EDGE_BEFORE + (i - i / 4) % (EDGE_BEFORE + EDGE_AFTER + 1));
            while (strays.size() != 0 || stray_on) @(posedge clk);
          end
        join
        traffic(40, 300);
      end
      "dl_reset": begin
        dup_pct = 10;
        reorder_pct = 30;
        for (int i = 0; i < 10; i++) begin
          fork
            traffic(20, 250);
            begin
              repeat ($urandom_range(6000, 100)) @(posedge clk);
              dl_reset($urandom_range(400, 1));
            end
          join
        end
        // Long enough for messages accepted after the last reset to play
        traffic(100, 300);
      end
      "random": begin
        late_pct = 10;
        early_pct = 10;
        dup_pct = 15;
        format_pct = 10;
        unknown_pct = 5;
        drop_pct = 10;
        bad_pct = 10;
        jump_pct = 5;
        reorder_pct = 30;
        wild_pct = 20;
        skip_pct = 10;
        for (int i = 0; i < 8; i++) begin
          traffic(40, 300);
          case ($urandom_range(
              3
          ))
            0: dl_reset($urandom_range(300, 1));
            1: begin
              wait_idle();
              jump($urandom_range(3));
            end
            default: ;
          endcase
        end
      end
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase

    wait_idle();
    repeat (300) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (lost_expect[port].size() != 0) fail($sformatf("LOST of port %0d never raised", port));
    end
    if (pending.size() != 0) fail($sformatf("%0d messages without their event", pending.size()));
    foreach (counts[id]) $display("event %0d: %0d", id, counts[id]);
    $display("%0d messages offered in the first cycle after a reset", offers_at_release);
    for (int port = 0; port < NUM_PORTS; port++) begin
      string line;
      line = "";
      for (int offset = -EDGE_BEFORE; offset <= EDGE_AFTER; offset++) begin
        int unsigned hits;
        hits = edge_offers[port].exists(offset) ? edge_offers[port][offset] : 0;
        line = {line, $sformatf(" %0d", hits)};
        if (name == "bf_edges" && hits == 0) begin
          fail($sformatf("no header offered %0d cycles from a BF start of port %0d", offset, port));
        end
      end
      $display("port %0d headers offered %0d to %0d cycles from a BF start:%s", port, -EDGE_BEFORE,
               EDGE_AFTER, line);
    end
    if (name == "bf_edges")
      $display("%0d messages four quarters ahead before a start accepted", early_flips);
    if (name == "dl_reset_edge" && edge_clears == 0) fail("no reset began with tunneled bytes");
    if (name == "port_off" && silent_drops == 0) fail("no message committed for a port turned off");
    if (name == "renumber_mid" && playing_jumps == 0) fail("no renumbering while words play");
    if (name == "renumber_lost" && discarded_slots < 12) begin
      fail($sformatf("only %0d committed slots discarded by renumberings", discarded_slots));
    end
    if (name == "stray_beat") begin
      string line;
      line = "";
      for (int offset = -EDGE_BEFORE; offset <= EDGE_AFTER; offset++) begin
        int unsigned hits;
        hits = stray_offsets.exists(offset) ? stray_offsets[offset] : 0;
        line = {line, $sformatf(" %0d", hits)};
        if (hits == 0) fail($sformatf("no stray beat offered %0d cycles from a BF start", offset));
      end
      $display("stray groups offered %0d to %0d cycles from a BF start:%s", -EDGE_BEFORE,
               EDGE_AFTER, line);
      $display("%0d stray beats offered, %0d taken", strays_offered, strays_taken);
      if (strays_taken == 0 || strays_taken != strays_offered) begin
        fail("stray beats not all taken");
      end
    end
    $display("%0d resets began with tunneled bytes, %0d ports turned off, %0d renumberings",
             edge_clears, off_events, mid_jumps);
    $display("%0d renumberings while words played, %0d messages of ports turned off",
             playing_jumps, silent_drops);
    $display("%0d committed slots discarded by renumberings", discarded_slots);
    $display("%0d messages accepted, %0d window restarts, %0d tunneled words played", accepted,
             restarts, played_words);
    if (accepted == 0 && name != "errors") fail("no message accepted");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
