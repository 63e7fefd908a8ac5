// DOWNLINK OUTCOMES

typedef enum int {
  CW_ACCEPTED  = 0,
  CW_LATE      = 1,
  CW_EARLY     = 2,
  CW_DUPLICATE = 3,
  CW_SEQUENCE  = 4,
  CW_FORMAT    = 5,
  CW_UNKNOWN   = 6,
  CW_REVISION  = 7,
  CW_FRAME     = 8   // in a frame dropped whole
} hfh_cw_outcome_e;

localparam int CW_NUM_OUTCOMES = 9;
typedef bit [CW_NUM_OUTCOMES-1:0] hfh_cw_mask_t;

function automatic string hfh_cw_mask_names(hfh_cw_mask_t mask);
  string text;
  text = "";
  for (int i = 0; i < CW_NUM_OUTCOMES; i++)
    if (mask[i]) begin
      hfh_cw_outcome_e outcome = hfh_cw_outcome_e'(i);
      text = {text, (text == "") ? "" : "|", outcome.name()};
    end
  return (text == "") ? "none" : text;
endfunction

// BF numbering with an unwrapped frame number, biased so every BF is positive
localparam longint CW_BF_PER_RF = 38_400;
localparam longint CW_RFN_BIAS = 4096;

// One control-word message as the test sends it
class hfh_cw_dl_message;
  int           id;
  int           flow;  // byte 4 bits 5:0
  int           seq;
  longint       abs_bf;  // quarter's first BF in the port's numbering
  byte unsigned data[$];

  // Header as sent, normally the port's values
  int           revision = 1;
  int           msg_type = 'h81;
  int           flow_high;  // byte 4 bits 7:6
  int           format_byte;
  int           log2_byte = 6;
  int           size_override = -1;
  int           x_override = -1;
  int           z_override = -1;

  // Filled on the way
  hfh_cw_mask_t mask;
  bit           window_only;  // failed the sequence window and nothing else
  bit           restart;  // the fourth window failure in a row, accepted
  longint       header_cycle = -1;
  longint       last_cycle = -1;
  int           played = -1;  // 1 data played, 0 zeros played, -1 not seen
  string        note;

  function new(int id);
    this.id = id;
  endfunction

  function int port();
    return flow & 3;
  endfunction

  function int rfn();
    return int'((abs_bf / CW_BF_PER_RF) % 4096);
  endfunction

  function int z();
    return (z_override >= 0) ? z_override : int'((abs_bf % CW_BF_PER_RF) / 256);
  endfunction

  function int x();
    return (x_override >= 0) ? x_override : int'(abs_bf % 256);
  endfunction

  function longint quarter();
    return abs_bf / CW_MSG_BFS;
  endfunction

  function int size_field();
    return (size_override >= 0) ? size_override : 8 + data.size();
  endfunction

  function void append(ref byte unsigned bytes[$], input bit concatenated);
    int size;
    size = size_field();
    bytes.push_back(byte'((revision << 4) | concatenated));
    bytes.push_back(byte'(msg_type));
    bytes.push_back(byte'(size >> 8));
    bytes.push_back(byte'(size));
    bytes.push_back(byte'((flow_high << 6) | (flow & 'h3f)));
    bytes.push_back(byte'(seq >> 8));
    bytes.push_back(byte'(seq));
    bytes.push_back(byte'(rfn()));
    bytes.push_back(byte'(z()));
    bytes.push_back(byte'(x()));
    bytes.push_back(byte'(format_byte));
    bytes.push_back(byte'(log2_byte));
    foreach (data[i]) bytes.push_back(data[i]);
  endfunction

  function string describe();
    return $sformatf("cw msg %0d flow %0d seq %0d quarter %0d/%0d/%0d%s", id, flow, seq, rfn() & 'hff,
                     int'((abs_bf % CW_BF_PER_RF) / 256), int'(abs_bf % 256),
                     note == "" ? "" : {" (", note, ")"});
  endfunction
endclass

class hfh_cw_dl_frame;
  int                id;
  bit [47:0]         destination;
  bit [47:0]         source = 48'h02_00_00_00_00_77;
  bit [15:0]         ethertype;
  hfh_cw_dl_message  messages[$];
  int                offsets[$];  // frame byte of each message header
  byte unsigned      bytes[$];
  longint            due_cycle;
  bit                bad;  // tuser on tlast
  longint            first_cycle = -1;
  longint            last_cycle = -1;
  longint            beat_cycles[$];

  function new(int id);
    this.id = id;
  endfunction

  function void build();
    byte unsigned field[$];
    bytes.delete();
    offsets.delete();
    for (int i = 5; i >= 0; i--) bytes.push_back(destination[8*i+:8]);
    for (int i = 5; i >= 0; i--) bytes.push_back(source[8*i+:8]);
    bytes.push_back(ethertype[15:8]);
    bytes.push_back(ethertype[7:0]);
    foreach (messages[i]) begin
      while (field.size() % 4 != 0) field.push_back(8'h00);
      offsets.push_back(14 + field.size());
      messages[i].append(field, i != messages.size() - 1);
    end
    while (field.size() < MIN_DATA_FIELD) field.push_back(8'h00);
    foreach (field[i]) bytes.push_back(field[i]);
  endfunction

  function int beats();
    return (bytes.size() + AXIS_BYTES - 1) / AXIS_BYTES;
  endfunction

  // Common headers for the tshark comparison
  function string chain();
    string line;
    line = "";
    foreach (messages[i])
      line = {line, (i == 0) ? "" : ", ",
              $sformatf("{\"revision\": %0d, \"c\": %0d, \"type\": %0d, \"size\": %0d}",
                        messages[i].revision, i != messages.size() - 1, messages[i].msg_type,
                        messages[i].size_field())};
    return line;
  endfunction
endclass

typedef class hfh_cw_dl_model;

// Sends frames on the receive stream, back to back from their due cycle
class hfh_cw_dl_driver extends hfh_component;
  virtual hfh_top_if vif;
  hfh_cw_dl_model    model;
  hfh_cw_dl_frame    pending[$];
  hfh_cw_dl_frame    current;
  int                beat_index;
  bit                tvalid;
  bit [AXIS_W-1:0]   tdata;
  bit [AXIS_KEEP_W-1:0] tkeep;
  bit                tlast;
  int                frames_sent;
  hfh_pcap_writer    pcap;
  int                dump;

  function new(virtual hfh_top_if vif, hfh_cw_dl_model model);
    super.new("cw_mac_rx");
    this.vif = vif;
    this.model = model;
  endfunction

  function void open_capture(string pcap_path, string dump_path);
    pcap = new(pcap_path);
    dump = $fopen(dump_path, "w");
  endfunction

  function void close_capture();
    if (pcap != null) pcap.close();
    if (dump != 0) $fclose(dump);
    dump = 0;
  endfunction

  function void push(hfh_cw_dl_frame frame);
    int i;
    frame.build();
    i = pending.size();
    while (i > 0 && pending[i-1].due_cycle > frame.due_cycle) i--;
    pending.insert(i, frame);
  endfunction

  function bit idle();
    return current == null && pending.size() == 0;
  endfunction

  virtual function void drive(longint unsigned cycle);
    if (!tvalid && current == null && pending.size() > 0 &&
        pending[0].due_cycle <= longint'(cycle)) begin
      current = pending.pop_front();
      beat_index = 0;
    end
    if (!tvalid && current != null) begin
      tdata = '0;
      tkeep = '0;
      for (int i = 0; i < AXIS_BYTES; i++)
        if (AXIS_BYTES * beat_index + i < current.bytes.size()) begin
          tdata[8*i+:8] = current.bytes[AXIS_BYTES*beat_index+i];
          tkeep[i] = 1'b1;
        end
      tlast = beat_index == current.beats() - 1;
      tvalid = 1'b1;
    end
    vif.mac_hfh_rx_tvalid = tvalid;
    vif.mac_hfh_rx_tdata = tvalid ? tdata : '0;
    vif.mac_hfh_rx_tkeep = tvalid ? tkeep : '0;
    vif.mac_hfh_rx_tlast = tvalid && tlast;
    vif.mac_hfh_rx_tuser = tvalid && tlast && current.bad;
  endfunction

  virtual function void sample(longint unsigned cycle);
    if (!(tvalid && vif.hfh_mac_rx_tready === 1'b1 && vif.rst_n === 1'b1)) return;
    if (beat_index == 0) current.first_cycle = longint'(cycle);
    current.beat_cycles.push_back(longint'(cycle));
    tvalid = 1'b0;
    if (!tlast) begin
      beat_index++;
      return;
    end
    current.last_cycle = longint'(cycle);
    frames_sent++;
    model.frame_done(current);
    if (pcap != null) begin
      hfh_eth_frame record;
      record = new();
      record.index = current.id;
      foreach (current.bytes[i]) record.data.push_back(current.bytes[i]);
      record.beat_cycle.push_back(longint'(current.first_cycle));
      pcap.frame_done(record);
      $fdisplay(dump, "{\"frame\": %0d, \"messages\": [%s]}", frames_sent - 1, current.chain());
    end
    current = null;
  endfunction

  virtual function void reset();
    current = null;
    tvalid = 1'b0;
  endfunction

  virtual function void report();
    hfh_log::info($sformatf("%s: %0d frames, %0d waiting", name, frames_sent, pending.size()));
  endfunction
endclass

// A quarter as the transmit side began it
class hfh_cw_quarter;
  int                port;
  longint            quarter;
  longint            begin_cycle;  // start of the BF before the quarter
  hfh_cw_dl_message  message;  // committed, or perhaps committed when maybe is set
  bit                maybe;
  int                choice = -1;  // 1 data, 0 zeros, as first seen
  bit                lost_free;  // LOST may or may not count
  bit                uncounted;  // under way at a renumbering, LOST never counts
  int                reset_state;  // downlink reset at the begin, see in_reset
endclass

// Downlink of the tunnel: the outcome of every message and the word of every
// tunneled subchannel in every transmitted BF. A commit whose tlast lies
// within commit_margin cycles before the start of BF a-1 may be accepted or
// late, and a message whose checks may see C on either side of a quarter
// boundary may be early or not. Such a message takes either outcome, and the
// words played in its quarter decide which one the counters must show.
class hfh_cw_dl_model;
  hfh_cfg            cfg;
  hfh_cw_cfg         cw_cfg;
  hfh_timing_model   timing;
  hfh_cw_dl_message  messages[$];
  hfh_cw_dl_message  slot_sure[NUM_PORTS][longint];
  hfh_cw_dl_message  slot_maybe[NUM_PORTS][longint];
  hfh_cw_quarter     played[NUM_PORTS][longint];
  int                next_id;
  int                next_frame;
  longint            commit_margin = 150;  // tlast to commit, at most
  longint            check_margin = 200;  // header to its checks, at most
  longint            counted_from;  // counter clear or reset
  longint            err_cleared_at = -1;
  longint            zero_from[NUM_PORTS];  // downlink reset span, -1 for none
  longint            zero_to[NUM_PORTS];
  longint            zero_margin = 3 * BF_CYCLES;
  int                global_unknown;
  int                global_revision;
  int                global_bad_frame;

  // Sequence window per port: the highest accepted number, the run of
  // window-only failures, and whether either depends on an open outcome
  bit                seq_has[NUM_PORTS];
  int                seq_last[NUM_PORTS];
  int                seq_run[NUM_PORTS];
  bit                seq_fuzzy[NUM_PORTS];

  // Renumberings: quarters begun before, LOST counted by each, BFs not checked
  hfh_cw_quarter     archived[NUM_PORTS][$];
  longint            renumber_cycle[NUM_PORTS][$];
  int                renumber_lost_lo[NUM_PORTS][$];
  int                renumber_lost_hi[NUM_PORTS][$];
  longint            skip_from[NUM_PORTS][$];
  longint            skip_to[NUM_PORTS][$];
  int                errors_before;

  function new(hfh_cfg cfg, hfh_cw_cfg cw_cfg, hfh_timing_model timing);
    this.cfg = cfg;
    this.cw_cfg = cw_cfg;
    this.timing = timing;
    foreach (zero_from[p]) begin
      zero_from[p] = -1;
      zero_to[p] = -1;
    end
  endfunction

  function void error(string text);
    hfh_log::error(text);
  endfunction

  // rst_n
  function void reset(longint cycle);
    messages.delete();
    foreach (slot_sure[p]) begin
      slot_sure[p].delete();
      slot_maybe[p].delete();
      played[p].delete();
      archived[p].delete();
      renumber_cycle[p].delete();
      renumber_lost_lo[p].delete();
      renumber_lost_hi[p].delete();
      skip_from[p].delete();
      skip_to[p].delete();
    end
    clear_sequence();
    counted_from = cycle;
    global_unknown = 0;
    global_revision = 0;
    global_bad_frame = 0;
  endfunction

  function void clear_sequence();
    foreach (seq_has[p]) begin
      seq_has[p] = 1'b0;
      seq_run[p] = 0;
      seq_fuzzy[p] = 1'b0;
    end
  endfunction

  // TIME
  function longint lock_abs();
    return (longint'(timing.lock_rfn) + CW_RFN_BIAS) * CW_BF_PER_RF;
  endfunction

  function longint port_bf_at(int port, longint cycle);
    longint delta;
    delta = cycle - longint'(timing.lock_cycle) - longint'(cfg.port[port].tx_offset);
    if (delta >= 0) return lock_abs() + delta / BF_CYCLES;
    return lock_abs() - ((-delta + BF_CYCLES - 1) / BF_CYCLES);
  endfunction

  function longint port_start(int port, longint abs_bf);
    return longint'(timing.lock_cycle) + longint'(cfg.port[port].tx_offset) +
           (abs_bf - lock_abs()) * BF_CYCLES;
  endfunction

  // First BF of a quarter some quarters after the one the port is sending
  function longint quarter_ahead(int port, longint cycle, int quarters);
    return (port_bf_at(port, cycle) / CW_MSG_BFS + quarters) * CW_MSG_BFS;
  endfunction

  // MESSAGES
  function hfh_cw_dl_message new_message(int port, longint abs_bf, int seq);
    hfh_cw_dl_message message;
    int t;
    message = new(next_id++);
    message.flow = port;
    message.seq = seq & 'hffff;
    message.abs_bf = abs_bf;
    message.msg_type = cfg.eth.type_cw;
    message.revision = cfg.eth.revision;
    t = cw_cfg.tcw_bytes(port);
    message.format_byte = t;
    repeat (cw_cfg.data_bytes(port)) message.data.push_back(8'($urandom));

    // The first word never reads as zero fill
    if (message.data.size() != 0) message.data[0][0] = 1'b1;
    return message;
  endfunction

  function hfh_cw_dl_frame new_frame(longint due_cycle);
    hfh_cw_dl_frame frame;
    frame = new(next_frame++);
    frame.destination = cfg.eth.local_mac;
    frame.ethertype = cfg.eth.ethertype;
    frame.due_cycle = due_cycle;
    return frame;
  endfunction

  // CHECKS
  // A frame has arrived whole. Each message is judged in order.
  function void frame_done(hfh_cw_dl_frame frame);
    hfh_cw_dl_message passed[$];
    hfh_cw_dl_message kept[$];
    if (frame.destination != cfg.eth.local_mac) return;
    if (frame.bad) begin
      global_bad_frame++;
      foreach (frame.messages[i]) begin
        frame.messages[i].last_cycle = frame.last_cycle;
        frame.messages[i].mask = hfh_cw_mask_t'(1 << CW_FRAME);
        messages.push_back(frame.messages[i]);
      end
      return;
    end
    foreach (frame.messages[i]) begin
      hfh_cw_dl_message message;
      int header_byte;
      message = frame.messages[i];
      header_byte = frame.offsets[i] + 11;
      message.header_cycle = frame.beat_cycles[header_byte / AXIS_BYTES];
      message.last_cycle = frame.last_cycle;
      message.mask = judge(message, kept);
      messages.push_back(message);
      if (message.mask[CW_ACCEPTED]) passed.push_back(message);
      if (message.mask[CW_ACCEPTED] || message.window_only) kept.push_back(message);
      if (message.mask == 0) error($sformatf("%s: no outcome", message.describe()));
    end

    // Commits at the end of the frame
    foreach (passed[i]) begin
      hfh_cw_dl_message message;
      int port;
      message = passed[i];
      port = message.port();
      commit_sequence(message);
      if (message.mask == hfh_cw_mask_t'(1 << CW_ACCEPTED))
        slot_sure[port][message.quarter()] = message;
      else if (!slot_maybe[port].exists(message.quarter()))
        slot_maybe[port][message.quarter()] = message;
    end
  endfunction

  local function hfh_cw_mask_t judge(hfh_cw_dl_message message, hfh_cw_dl_message passed[$]);
    hfh_cw_mask_t mask;
    int port;
    int t;
    port = message.port();
    if (message.revision != cfg.eth.revision) begin
      global_revision++;
      return hfh_cw_mask_t'(1 << CW_REVISION);
    end
    if (message.msg_type != cfg.eth.type_cw) begin
      error($sformatf("%s: the model judges control-word messages only", message.describe()));
      return 0;
    end
    if (message.flow > 3 || !cw_cfg.active(port)) begin
      global_unknown++;
      return hfh_cw_mask_t'(1 << CW_UNKNOWN);
    end

    // Format
    t = cw_cfg.tcw_bytes(port);
    if (message.flow_high != 0 || message.format_byte != t || message.log2_byte != 6 ||
        message.size_field() != 8 + cw_cfg.data_bytes(port) || message.x() % 64 != 0 ||
        !cw_cfg.xs[port][message.x()/64] || message.z() > 149)
      return hfh_cw_mask_t'(1 << CW_FORMAT);
    mask = timing_checks(message, passed);
    return window_check(message, mask);
  endfunction

  // The window decides before late, early and duplicate. A failure counts
  // towards a restart only when every later check passes.
  local function hfh_cw_mask_t window_check(hfh_cw_dl_message message, hfh_cw_mask_t rest);
    int port;
    int window;
    shortint distance;
    bit exact;
    port = message.port();
    window = int'(cw_cfg.seq_window[port]);
    exact = rest == hfh_cw_mask_t'(1 << CW_ACCEPTED);
    if (window != 0 && seq_has[port]) begin
      distance = shortint'(message.seq - seq_last[port]);
      if (seq_fuzzy[port]) return rest | hfh_cw_mask_t'(1 << CW_SEQUENCE);
      if (!(distance > -window && distance <= window)) begin
        if (seq_run[port] >= 3 && exact) begin
          message.restart = 1'b1;
          seq_run[port] = 0;
          return rest;
        end
        message.window_only = exact;
        if (exact) seq_run[port]++;
        else if (rest[CW_ACCEPTED]) seq_fuzzy[port] = 1'b1;
        return hfh_cw_mask_t'(1 << CW_SEQUENCE);
      end
    end
    if (exact) seq_run[port] = 0;
    else if (rest[CW_ACCEPTED] && window != 0) seq_fuzzy[port] = 1'b1;
    return rest;
  endfunction

  local function void commit_sequence(hfh_cw_dl_message message);
    int port;
    shortint distance;
    port = message.port();
    if (message.mask != hfh_cw_mask_t'(1 << CW_ACCEPTED)) begin
      if (cw_cfg.seq_window[port] != 0) seq_fuzzy[port] = 1'b1;
      return;
    end
    distance = shortint'(message.seq - seq_last[port]);
    if (!seq_has[port] || distance > 0 || message.restart) begin
      seq_last[port] = message.seq;
      seq_has[port] = 1'b1;
    end
  endfunction

  local function hfh_cw_mask_t timing_checks(hfh_cw_dl_message message,
                                             hfh_cw_dl_message passed[$]);
    hfh_cw_mask_t mask;
    int port;
    longint a;
    longint start_before;
    longint c_early;
    longint c_late;
    port = message.port();

    // Late at the commit, which follows tlast by a few cycles
    a = message.abs_bf;
    start_before = port_start(port, a - 1);
    mask = 0;
    if (message.last_cycle >= start_before) return hfh_cw_mask_t'(1 << CW_LATE);
    if (message.last_cycle + commit_margin >= start_before) mask[CW_LATE] = 1'b1;

    // Early against the quarter holding C, C = T + 2 while BF T is sent
    c_early = port_bf_at(port, message.header_cycle) + 2;
    c_late = port_bf_at(port, message.last_cycle + check_margin) + 2;
    if (a / CW_MSG_BFS - c_late / CW_MSG_BFS >= 4) return hfh_cw_mask_t'(1 << CW_EARLY);
    if (a / CW_MSG_BFS - c_early / CW_MSG_BFS >= 4) mask[CW_EARLY] = 1'b1;

    // Duplicate of a committed message or of one earlier in the frame
    if (slot_sure[port].exists(message.quarter())) begin
      mask[CW_DUPLICATE] = 1'b1;
      return mask[CW_LATE] ? (mask & ~hfh_cw_mask_t'(1 << CW_EARLY)) : mask;
    end
    foreach (passed[i])
      if (passed[i].port() == port && passed[i].quarter() == message.quarter()) begin
        mask[CW_DUPLICATE] = 1'b1;
        return mask;
      end
    if (slot_maybe[port].exists(message.quarter())) mask[CW_DUPLICATE] = 1'b1;
    mask[CW_ACCEPTED] = 1'b1;
    return mask;
  endfunction

  // RESETS
  function void dl_reset_set(longint cycle);
    clear_sequence();
    foreach (slot_sure[p]) begin
      slot_sure[p].delete();
      slot_maybe[p].delete();
      zero_from[p] = cycle;
      zero_to[p] = -1;
    end
  endfunction

  function void dl_reset_release(longint cycle);
    foreach (zero_to[p]) zero_to[p] = cycle;
  endfunction

  // RENUMBERING
  // The port's TX_OFFSET is written in about cycle. Committed quarters not yet
  // begun count LOST, and a quarter whose first BF begins within the write's
  // reach may have begun or not. The quarter under way in the new numbering
  // plays zeros uncounted, and the BFs around the jump are not checked.
  function void renumber(int port, longint cycle, longint new_offset);
    longint begun_early;
    longint begun_late;
    int lo;
    int hi;
    hfh_cw_quarter record;
    begun_early = port_bf_at(port, cycle) + 1;
    begun_late = port_bf_at(port, cycle + 40) + 1;
    lo = 0;
    hi = 0;
    foreach (slot_sure[port][q]) begin
      if (q * CW_MSG_BFS > begun_late) lo++;
      if (q * CW_MSG_BFS > begun_early) hi++;
    end
    foreach (slot_maybe[port][q])
      if (!slot_sure[port].exists(q) && q * CW_MSG_BFS > begun_early) hi++;
    renumber_cycle[port].push_back(cycle);
    renumber_lost_lo[port].push_back(lo);
    renumber_lost_hi[port].push_back(hi);
    slot_sure[port].delete();
    slot_maybe[port].delete();
    foreach (played[port][q]) archived[port].push_back(played[port][q]);
    played[port].delete();

    cfg.port[port].tx_offset = TX_OFFSET_W'(new_offset);
    skip_from[port].push_back(cycle - BF_CYCLES);
    skip_to[port].push_back(cycle + 40 + 2 * BF_CYCLES);
    for (longint bf = port_bf_at(port, cycle); bf <= port_bf_at(port, cycle + 40) + 1; bf++) begin
      if (played[port].exists(bf / CW_MSG_BFS)) continue;
      record = new();
      record.port = port;
      record.quarter = bf / CW_MSG_BFS;
      record.begin_cycle = cycle;
      record.uncounted = 1'b1;
      record.reset_state = in_reset(port, cycle);
      played[port][record.quarter] = record;
    end
  endfunction

  function bit skipped(int port, longint cycle);
    foreach (skip_from[port][i])
      if (cycle >= skip_from[port][i] && cycle <= skip_to[port][i]) return 1'b1;
    return 1'b0;
  endfunction

  // 0 outside a downlink reset, 1 inside, 2 near its edges
  function int in_reset(int port, longint cycle);
    if (zero_from[port] < 0) return 0;
    if (cycle + zero_margin < zero_from[port]) return 0;
    if (zero_to[port] >= 0 && cycle > zero_to[port] + zero_margin) return 0;
    if (cycle > zero_from[port] + zero_margin &&
        (zero_to[port] < 0 || cycle + zero_margin < zero_to[port]))
      return 1;
    return 2;
  endfunction

  // PLAYOUT
  // The quarter of a BF, created when the transmit side begins it
  function hfh_cw_quarter quarter_of(int port, longint abs_bf, bit first_after_lock);
    hfh_cw_quarter record;
    longint q;
    q = abs_bf / CW_MSG_BFS;
    if (played[port].exists(q)) return played[port][q];
    record = new();
    record.port = port;
    record.quarter = q;
    record.begin_cycle = port_start(port, q * CW_MSG_BFS - 1);
    if (slot_sure[port].exists(q)) record.message = slot_sure[port][q];
    else if (slot_maybe[port].exists(q)) begin
      record.message = slot_maybe[port][q];
      record.maybe = 1'b1;
    end
    record.reset_state = in_reset(port, record.begin_cycle);
    record.lost_free = first_after_lock || abs_bf % CW_MSG_BFS != 0 || record.reset_state != 0;
    if (record.reset_state == 1) record.message = null;
    played[port][q] = record;
    return record;
  endfunction

  // The monitor saw the quarter's words: data or zeros
  function void resolve(hfh_cw_quarter record, bit data_played);
    record.choice = data_played;
    if (record.message == null) return;
    record.message.played = data_played;
    if (record.maybe) begin
      hfh_cw_mask_t keep;
      keep = data_played ? hfh_cw_mask_t'(1 << CW_ACCEPTED) :
                           (record.message.mask & ~hfh_cw_mask_t'(1 << CW_ACCEPTED));
      if (keep == 0) error($sformatf("%s: played zeros although it must be accepted",
                                     record.message.describe()));
      else record.message.mask = keep;
    end
  endfunction

  // COUNTERS
  // Range of a port's counter for a read whose access begins in read_cycle
  function void expected_counter(int port, hfh_cw_cnt_e kind, longint read_cycle,
                                 output int lo, output int hi);
    lo = 0;
    hi = 0;
    if (kind == CW_CNT_LOST) begin
      longint next_q;
      hfh_cw_quarter records[$];

      foreach (renumber_cycle[port][i]) begin
        if (renumber_cycle[port][i] < counted_from || renumber_cycle[port][i] >= read_cycle)
          continue;
        if (renumber_cycle[port][i] + 200 <= read_cycle) lo += renumber_lost_lo[port][i];
        hi += renumber_lost_hi[port][i];
      end

      // A quarter begun just before the read may not have been seen yet
      next_q = (port_bf_at(port, read_cycle) + 1) / CW_MSG_BFS;
      if (!played[port].exists(next_q) && cw_cfg.xs[port][int'(next_q % 4)] &&
          port_start(port, next_q * CW_MSG_BFS - 1) <= read_cycle &&
          !slot_sure[port].exists(next_q))
        hi++;
      foreach (archived[port][i]) records.push_back(archived[port][i]);
      foreach (played[port][q]) records.push_back(played[port][q]);
      foreach (records[i]) begin
        hfh_cw_quarter record;
        bit lost;
        bit maybe_lost;
        record = records[i];
        if (!cw_cfg.xs[port][int'(record.quarter % 4)] || record.reset_state == 1 ||
            record.uncounted)
          continue;
        if (record.begin_cycle + 100 < counted_from || record.begin_cycle >= read_cycle) continue;
        lost = record.message == null || (record.maybe && record.choice == 0);
        maybe_lost = record.maybe && record.choice < 0;
        if (record.lost_free || record.begin_cycle < counted_from + 100 ||
            record.begin_cycle + 200 > read_cycle) begin
          if (lost || maybe_lost) hi++;
        end else begin
          if (lost) lo++;
          if (lost || maybe_lost) hi++;
        end
      end
      return;
    end
    foreach (messages[i]) begin
      hfh_cw_mask_t mask;
      hfh_cw_outcome_e outcome;
      mask = messages[i].mask;
      if (messages[i].port() != port || messages[i].flow > 3) continue;
      if (messages[i].last_cycle < counted_from) continue;
      case (kind)
        CW_CNT_ACCEPTED:  outcome = CW_ACCEPTED;
        CW_CNT_LATE:      outcome = CW_LATE;
        CW_CNT_EARLY:     outcome = CW_EARLY;
        CW_CNT_DUPLICATE: outcome = CW_DUPLICATE;
        CW_CNT_SEQUENCE:  outcome = CW_SEQUENCE;
        CW_CNT_FORMAT:    outcome = CW_FORMAT;
        default:          return;
      endcase
      if (!mask[outcome]) continue;
      if (mask == hfh_cw_mask_t'(1 << outcome)) lo++;
      hi++;
    end
  endfunction

  // Every message must have one outcome the model allows, each played quarter
  // must have been seen
  function void summary();
    int counts[CW_NUM_OUTCOMES];
    int either;
    foreach (messages[i]) begin
      for (int k = 0; k < CW_NUM_OUTCOMES; k++) if (messages[i].mask[k]) counts[k]++;
      if ($countones(messages[i].mask) > 1) either++;
    end
    hfh_log::info($sformatf("cw downlink: %0d messages, accepted %0d, late %0d, early %0d, duplicate %0d, format %0d, unknown %0d, revision %0d, %0d with two outcomes allowed",
                            messages.size(), counts[CW_ACCEPTED], counts[CW_LATE],
                            counts[CW_EARLY], counts[CW_DUPLICATE], counts[CW_FORMAT],
                            counts[CW_UNKNOWN], counts[CW_REVISION], either));
  endfunction
endclass

// Word 0 of every transmitted BF: the synchronization byte, HFN, BFN,
// SUBCHANNEL2 bytes and the tunneled words, zeros elsewhere
class hfh_cw_tx_monitor extends hfh_component;
  virtual hfh_top_if vif;
  int                port;
  hfh_cfg            cfg;
  hfh_cw_cfg         cw_cfg;
  hfh_cw_dl_model    model;
  hfh_timing_model   timing;
  bit                active;
  longint            start_cycle;
  longint            last_beat_cycle;
  int                beats;
  int                z;
  int                x;
  byte unsigned      bytes[];
  bit                iq_zero = 1'b1;  // no downlink IQ flow, every IQ bit zero
  longint            check_from = -1;
  bit                seen_first;
  longint            bf_checked;
  longint            words_checked;
  longint            words_data;

  function new(virtual hfh_top_if vif, int port, hfh_cfg cfg, hfh_cw_cfg cw_cfg,
               hfh_cw_dl_model model, hfh_timing_model timing);
    super.new($sformatf("cw_tx%0d", port));
    this.vif = vif;
    this.port = port;
    this.cfg = cfg;
    this.cw_cfg = cw_cfg;
    this.model = model;
    this.timing = timing;
  endfunction

  virtual function void reset();
    active = 1'b0;
    seen_first = 1'b0;
  endfunction

  function void error(string text);
    hfh_log::error($sformatf("port %0d BF %0d/%0d at cycle %0d: %s", port, z, x, start_cycle,
                             text));
  endfunction

  virtual function void sample(longint unsigned cycle);
    int m;
    bit [BEAT_W-1:0] data;
    if (vif.rst_n !== 1'b1) return;
    if (vif.hfh_pcs_tx_valid[port] !== 1'b1) return;
    m = option_mult(OPTION_W'(cfg.port[port].option));
    data = vif.hfh_pcs_tx_data[port];
    if (vif.hfh_pcs_tx_bf_start[port] === 1'b1) begin
      active = 1'b1;
      start_cycle = longint'(cycle);
      beats = 0;
      z = int'(vif.hfh_pcs_tx_z[port]);
      x = int'(vif.hfh_pcs_tx_x[port]);
      bytes = new[16 * m];
    end else if (!active) begin
      return;
    end
    if (beats < m) for (int i = 0; i < 16; i++) bytes[16*beats+i] = data[8*i+:8];
    beats++;
    last_beat_cycle = longint'(cycle);
    if (beats == m) begin
      active = 1'b0;
      bf_done();
    end
  endfunction

  function void bf_done();
    longint abs_bf;
    int rfn;
    int m;
    int t;
    bit first;
    byte unsigned expected[$];
    first = !seen_first;
    seen_first = 1'b1;
    if (check_from < 0 || start_cycle < check_from || !timing.locked) return;
    if (model.skipped(port, start_cycle)) return;
    bf_checked++;
    m = option_mult(OPTION_W'(cfg.port[port].option));
    t = cw_cfg.tcw_bytes(port);

    // Numbering from local time
    abs_bf = model.port_bf_at(port, start_cycle);
    if (model.port_start(port, abs_bf) != start_cycle) begin
      error("BF does not start on the port's BF boundary");
      return;
    end
    if (z != int'((abs_bf % CW_BF_PER_RF) / 256) || x != int'(abs_bf % 256)) begin
      error($sformatf("expected Z %0d X %0d", (abs_bf % CW_BF_PER_RF) / 256, abs_bf % 256));
      return;
    end
    rfn = int'((abs_bf / CW_BF_PER_RF) % 4096);

    // Control word without the tunnel
    repeat (m) expected.push_back(8'h00);
    if (x == 0) expected[0] = 8'hBC;
    else if (x == 64) expected[0] = 8'(z);
    else if (x == 128) expected[0] = 8'(rfn);
    else if (x == 192) expected[0] = 8'(rfn >> 8) & 8'h0F;
    else if (x % 64 == 2 && !cw_cfg.tunneled(port, x)) expected[0] = cfg.port[port].subchannel2[8*(x/64)+:8];

    if (cw_cfg.active(port)) void'(model.quarter_of(port, abs_bf, first));
    if (cw_cfg.tunneled(port, x)) check_tunneled(abs_bf, first, t, expected);
    else compare(expected, "control word");

    // IQ block
    if (iq_zero)
      for (int i = m; i < 16 * m; i++)
        if (bytes[i] != 0) begin
          error($sformatf("IQ byte %0d is %02x without a downlink flow", i - m, bytes[i]));
          break;
        end
  endfunction

  local function void compare(byte unsigned expected[$], string what);
    foreach (expected[i])
      if (bytes[i] != expected[i]) begin
        error($sformatf("%s byte %0d is %02x, expected %02x", what, i, bytes[i], expected[i]));
        return;
      end
  endfunction

  local function bit equals(byte unsigned expected[$]);
    foreach (expected[i]) if (bytes[i] != expected[i]) return 1'b0;
    return 1'b1;
  endfunction

  local function void check_tunneled(longint abs_bf, bit first, int t, byte unsigned zeros[$]);
    hfh_cw_quarter record;
    byte unsigned with_data[$];
    int base;
    int reset_state;
    bit data_ok;
    bit zero_ok;
    words_checked++;
    zeros[0] = 8'h00;
    record = model.quarter_of(port, abs_bf, first);
    reset_state = model.in_reset(port, start_cycle);
    with_data = zeros;
    if (record.message != null) begin
      base = cw_cfg.rank(port, x % 64) * t;
      for (int j = 0; j < t; j++) with_data[j] = record.message.data[base+j];
    end
    data_ok = record.message != null && equals(with_data);
    zero_ok = equals(zeros);

    // Allowed words
    if (reset_state == 1 || record.message == null) begin
      if (!zero_ok && !(first && data_ok)) begin
        compare(zeros, reset_state == 1 ? "tunneled word during a downlink reset" :
                                          "tunneled word of a quarter without a message");
      end
      if (record.choice < 0) model.resolve(record, 1'b0);
      return;
    end
    if (data_ok) words_data++;
    if (first || reset_state == 2) begin
      if (!data_ok && !zero_ok) compare(with_data, "tunneled word");
      return;
    end
    if (record.choice < 0 && record.maybe) begin
      if (data_ok) model.resolve(record, 1'b1);
      else if (zero_ok) model.resolve(record, 1'b0);
      else compare(with_data, "tunneled word");
      return;
    end
    if (record.choice < 0) begin
      model.resolve(record, 1'b1);
      if (!data_ok) compare(with_data, $sformatf("tunneled word of %s", record.message.describe()));
      return;
    end
    if (record.choice == 1 && !data_ok)
      compare(with_data, $sformatf("tunneled word of %s", record.message.describe()));
    if (record.choice == 0 && !zero_ok)
      compare(zeros, $sformatf("tunneled word, the quarter played zeros so far (%s)",
                               record.message.describe()));
  endfunction

  virtual function void report();
    hfh_log::info($sformatf("%s: %0d BFs checked, %0d tunneled words, %0d carried message data",
                            name, bf_checked, words_checked, words_data));
  endfunction
endclass
