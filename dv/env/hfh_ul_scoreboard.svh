// Takes the control-word messages of an uplink frame, returns the common header
virtual class hfh_cw_checker;
  pure virtual function string check(hfh_eth_frame frame, int unsigned at, string prefix,
                                     int unsigned position, bit c_bit);
endclass

class hfh_ul_scoreboard extends hfh_frame_listener;
  hfh_cfg          cfg;
  hfh_ul_model     model;
  hfh_cw_checker   cw;  // control-word messages, tunnel builds only
  int              dump;  // common headers per frame for the tshark comparison
  bit              verbose;

  // PER FLOW
  bit [SEQ_W-1:0]  next_seq[NUM_FLOWS];
  int unsigned     flow_epoch[NUM_FLOWS];
  int unsigned     flow_generation[NUM_FLOWS];
  int unsigned     sent[NUM_FLOWS];
  int unsigned     dropped_min[NUM_FLOWS];
  int unsigned     dropped_max[NUM_FLOWS];
  int unsigned     total_sent[NUM_FLOWS];  // not cleared by an uplink reset
  int unsigned     late_possible[NUM_FLOWS];  // sent since the clear that may count DEADLINE
  int unsigned     late_sure[NUM_FLOWS];  // and those that must

  // RADIO FRAME NUMBER
  // Messages whose number field was compared with the model, those sent before
  // the port decoded its BFN words, and the flow's checked pairs of radio frame
  // 255 mod 256 at Z = 149 followed by radio frame 0 at Z = 0, X = 0
  int unsigned     rfn_checked[NUM_FLOWS];
  int unsigned     rfn_unchecked[NUM_FLOWS];
  int unsigned     rfn_wraps[NUM_FLOWS];
  bit              rfn_last_checked[NUM_FLOWS];
  bit [7:0]        rfn_last_field[NUM_FLOWS];
  bit [Z_W-1:0]    rfn_last_z[NUM_FLOWS];

  // A message picked after its deadline leaves later still, so it counts
  // DEADLINE. Picks go in deadline order and leave in pick order, and the
  // staging holds at most 16 messages and 512 beats. So when the messages with
  // earlier deadlines that are still unsent a BF after a message's deadline
  // exceed the staging, that message was picked after its deadline.
  longint unsigned staging_bytes = 512 * AXIS_BYTES + 16 * 1512 + 1536;
  hfh_ul_message   sent_log[$];
  longint unsigned sent_header[$];

  // COUNTER TIMING
  // The shared SENT and DEADLINE event of a message is presented 2 to 162
  // cycles after the MAC takes the beat with its first byte, and a read takes
  // events presented 100 or more cycles before its first access cycle and none
  // from that cycle on. A clear drops events presented up to its own first
  // access cycle. Every bound below is taken from the first-byte beat.
  localparam longint unsigned EVENT_FIRST = 2;
  localparam longint unsigned EVENT_LAST = 162;
  localparam longint unsigned READ_LAG = 100;
  bit              cleared;
  longint unsigned clear_cycle;  // first access cycle of the clearing write
  longint unsigned header_cycles[NUM_FLOWS][$];  // first-byte beat of every message sent
  bit              near_deadline[NUM_FLOWS][$];  // and whether it may count DEADLINE
  longint unsigned sure_late_beat[NUM_FLOWS][$];  // messages that must count, by the staging

  // EARLIEST DEADLINE FIRST
  // Due times here are the last beat at the PCS pins. The framer may write the
  // row that ends a BF only with the next BF's first bytes, so the hardware can
  // see a message as due up to a BF later, hence the tolerance.
  bit              check_order = 1'b1;
  int unsigned     order_tolerance = 2 * BF_CYCLES;
  hfh_ul_message   recent[$];  // last messages sent, oldest first
  int unsigned     order_errors;

  // DEADLINE BY LOCAL BF
  // A message is due up to a BF after its last beat, so its deadline is one of
  // two local BFs. It counts DEADLINE when the MAC takes the beat with its first
  // byte in a BF after the later one, and may count in the later one itself.
  // Nothing bounds the time from a drop to its event, so the event is taken to
  // follow the flow's next message sent by up to drop_after cycles. A drop
  // follows the group's last beat.
  hfh_timing_model timing;
  longint unsigned drop_after = 1000;
  int unsigned     deadline_lo[NUM_FLOWS];
  int unsigned     deadline_hi[NUM_FLOWS];
  longint unsigned late_beat[NUM_FLOWS][$];  // first-byte beat of each message that may count
  bit              late_sure_beat[NUM_FLOWS][$];
  longint unsigned drop_due[NUM_FLOWS][$];  // last beat of each message not sent
  longint unsigned drop_before[NUM_FLOWS][$];  // first beat of the flow's next message sent
  bit              drop_sure[NUM_FLOWS][$];
  longint unsigned edge_beat[NUM_FLOWS][$];  // messages taken in their earliest deadline BF
  string           edge_text[NUM_FLOWS][$];

  // Messages sent later than their ring can hold them, only the few picked
  // before their BFs would be overwritten may do so
  int unsigned     held_past_ring;
  string           held_example;

  // ETHERNET REGISTER WRITES
  // A write applies to the frames built after it takes effect, and a frame is
  // built after its first message is due and no later than the first offer of
  // its first beat. A frame therefore carries one setting of that span, no
  // older than the previous frame's. Appends and later message headers may
  // follow any newer setting up to the frame's last beat. Until a test starts
  // tracking the writes, cfg.eth applies to every frame.
  hfh_eth_cfg_t    eth_setting[$];
  longint unsigned eth_from[$];  // first access cycle of the write, the setting applies after it
  longint unsigned offered[$];  // first offer of each frame's first beat, when a test records it
  hfh_eth_cfg_t    eth;  // setting of the frame being checked
  int unsigned     eth_index;  // setting of the frame, kept for the next
  int unsigned     eth_last;
  longint unsigned message_due;  // of the message just checked, 0 when unknown
  int unsigned     eth_changes;  // frames whose setting differs from the frame before
  int unsigned     eth_open;  // frames whose span held more than one setting

  // FRAME STATISTICS
  int unsigned     frames;
  int unsigned     messages;
  int unsigned     most_messages;
  int unsigned     longest_data_field;
  int unsigned     padded_frames;
  int unsigned     frames_at_message_limit;
  int unsigned     frames_near_length_limit;  // next message would not have fitted
  longint unsigned latency_max;  // cycles
  string           latency_worst;
  int unsigned     latency_count;

  function new(hfh_cfg cfg, hfh_ul_model model, string dump_path);
    this.cfg = cfg;
    this.model = model;
    verbose = $test$plusargs("UL_VERBOSE");
    dump = $fopen(dump_path, "w");
    if (dump == 0) hfh_log::error($sformatf("cannot open %s", dump_path));
  endfunction

  function void reset();
    recent.delete();
    held_past_ring = 0;
    foreach (next_seq[f]) begin
      next_seq[f] = 0;
      sent[f] = 0;
      dropped_min[f] = 0;
      dropped_max[f] = 0;
      total_sent[f] = 0;
      late_possible[f] = 0;
      late_sure[f] = 0;
      header_cycles[f].delete();
      near_deadline[f].delete();
      sure_late_beat[f].delete();
      deadline_lo[f] = 0;
      deadline_hi[f] = 0;
      late_beat[f].delete();
      late_sure_beat[f].delete();
      drop_due[f].delete();
      drop_before[f].delete();
      drop_sure[f].delete();
      edge_beat[f].delete();
      edge_text[f].delete();
      rfn_checked[f] = 0;
      rfn_unchecked[f] = 0;
      rfn_wraps[f] = 0;
      rfn_last_checked[f] = 1'b0;
      flow_epoch[f] = model.epoch;
      sent_log.delete();
      sent_header.delete();
    end
  endfunction

  local function int unsigned get16(hfh_eth_frame frame, int unsigned at);
    return {frame.data[at], frame.data[at+1]};
  endfunction

  virtual function void frame_done(hfh_eth_frame frame);
    int unsigned length;
    int unsigned header;
    int unsigned at;
    int unsigned field_end;
    int unsigned count;
    int unsigned chain_end;
    bit more;
    string line;
    string prefix;
    longint unsigned previous_beat;

    prefix = $sformatf("uplink frame %0d", frame.index);
    length = frame.data.size();
    frames++;

    // ETHERNET HEADER
    eth = cfg.eth;
    if (eth_setting.size() != 0) pick_setting(frame, prefix);
    header = eth.vlan_enable ? 18 : 14;
    if (length < header + MIN_DATA_FIELD) begin
      hfh_log::error($sformatf("%s: %0d bytes, below the minimum", prefix, length));
      return;
    end
    for (int unsigned i = 0; i < 6; i++) begin
      if (frame.data[i] != eth.dest_mac[8*(5-i)+:8])
        hfh_log::error($sformatf("%s: destination MAC byte %0d is %02x", prefix, i,
                                 frame.data[i]));
      if (frame.data[6+i] != eth.src_mac[8*(5-i)+:8])
        hfh_log::error($sformatf("%s: source MAC byte %0d is %02x", prefix, i, frame.data[6+i]));
    end
    if (eth.vlan_enable) begin
      if (get16(frame, 12) != 16'h8100 || get16(frame, 14) != eth.vlan_tci)
        hfh_log::error($sformatf("%s: VLAN tag %04x %04x", prefix, get16(frame, 12),
                                 get16(frame, 14)));
    end
    if (get16(frame, header - 2) != eth.ethertype)
      hfh_log::error($sformatf("%s: EtherType %04x", prefix, get16(frame, header - 2)));

    field_end = length;
    if (length - header > largest_data_field())
      hfh_log::error($sformatf("%s: data field of %0d bytes over the maximum %0d", prefix,
                               length - header, largest_data_field()));
    if (length - header > longest_data_field) longest_data_field = length - header;

    // MESSAGE CHAIN
    // The chain is walked by payload size, so a wrong C bit is reported rather than followed.
    at = header;
    count = 0;
    more = 1'b1;
    line = $sformatf("{\"frame\": %0d, \"messages\": [", frames - 1);
    while (more) begin
      int unsigned size;
      int unsigned next;
      if (at + ECPRI_HDR_BYTES + MSG_HDR_BYTES > field_end) begin
        hfh_log::error($sformatf("%s: chain runs past the frame end at data byte %0d", prefix,
                                 at - header));
        break;
      end
      size = get16(frame, at + 2);
      if (at + ECPRI_HDR_BYTES + size > field_end) begin
        hfh_log::error($sformatf("%s: payload size %0d runs past the frame end", prefix, size));
        break;
      end
      next = at + ECPRI_HDR_BYTES + size;
      while ((next - header) % 4 != 0) next++;
      more = next + ECPRI_HDR_BYTES <= field_end && frame.data[next] != 0;
      if (frame.data[at][0] != more)
        hfh_log::error($sformatf("%s: message %0d has C=%0d", prefix, count, frame.data[at][0]));
      if (count != 0) line = {line, ", "};
      message_due = 0;
      if (cw != null && frame.data[at+1] == eth.type_cw)
        line = {line, cw.check(frame, at, prefix, count, more)};
      else line = {line, check_message(frame, at, prefix, count, more)};
      if (eth_setting.size() != 0 && count != 0)
        check_append(prefix, count, at + ECPRI_HDR_BYTES + size - header, previous_beat);
      previous_beat = frame.byte_cycle(at);
      at += ECPRI_HDR_BYTES + size;
      count++;
      if (more) begin
        for (int unsigned i = at; i < next; i++)
          if (frame.data[i] != 0)
            hfh_log::error($sformatf("%s: alignment byte %0d not zero", prefix, i - header));
        at = next;
      end
    end
    line = {line, "]}"};
    if (dump != 0) $fdisplay(dump, "%s", line);

    // PADDING AND LIMITS
    chain_end = at - header;
    for (int unsigned i = at; i < field_end; i++)
      if (frame.data[i] != 0) begin
        hfh_log::error($sformatf("%s: padding byte %0d not zero", prefix, i - header));
        break;
      end
    if (length - header > MIN_DATA_FIELD && length - header > ((chain_end + 3) & ~3))
      hfh_log::error($sformatf("%s: %0d data bytes after a chain of %0d", prefix,
                               length - header, chain_end));
    if (chain_end < MIN_DATA_FIELD) padded_frames++;
    if (count > MAX_MSGS_PER_FRAME)
      hfh_log::error($sformatf("%s: %0d messages", prefix, count));
    if (count == MAX_MSGS_PER_FRAME) frames_at_message_limit++;
    if (count > most_messages) most_messages = count;
    messages += count;
  endfunction

  // One message, returns its common header as the model sees it
  local function string check_message(hfh_eth_frame frame, int unsigned at, string prefix,
                                      int unsigned position, bit c_bit);
    int unsigned flow;
    int unsigned size;
    hfh_ul_message message;
    string where;
    int unsigned model_size;
    int unsigned model_revision;  // as the model expects it, for the tshark comparison
    int unsigned model_type;

    flow = frame.data[at+4];
    size = get16(frame, at + 2);
    where = $sformatf("%s message %0d", prefix, position);

    // COMMON HEADER
    model_revision = frame.data[at][7:4];
    model_type = frame.data[at+1];
    if (!header_allowed(frame.data[at][7:4], frame.data[at+1])) begin
      hfh_log::error($sformatf("%s: revision %0d, type %02x", where, frame.data[at][7:4],
                               frame.data[at+1]));
      model_revision = eth.revision;
      model_type = eth.type_iq;
    end
    if (frame.data[at][3:1] != 0) hfh_log::error($sformatf("%s: reserved bits set", where));
    if (flow >= NUM_FLOWS) begin
      hfh_log::error($sformatf("%s: flow byte %02x", where, flow));
      return common_header(eth.revision, c_bit, frame.data[at+1], size);
    end

    // MODEL MATCH
    message = match(flow, frame.data[at+8], frame.data[at+9], where, frame.byte_cycle(at));
    if (message == null)
      return common_header(frame.data[at][7:4], c_bit, frame.data[at+1], size);
    model_size = MSG_HDR_BYTES + message.data.size();
    if (size != model_size)
      hfh_log::error($sformatf("%s: payload size %0d, expected %0d (%s)", where, size,
                               model_size, message.describe()));

    // MESSAGE HEADER
    message_due = message.due_cycle;
    if (message.epoch != flow_epoch[flow] || message.generation != flow_generation[flow]) begin
      flow_epoch[flow] = message.epoch;
      flow_generation[flow] = message.generation;
      next_seq[flow] = 0;
    end
    if (get16(frame, at + 5) != next_seq[flow])
      hfh_log::error($sformatf("%s: sequence %0d, expected %0d (%s)", where, get16(frame, at + 5),
                               next_seq[flow], message.describe()));
    next_seq[flow] = get16(frame, at + 5) + 1;
    if (message.rfn_known && frame.data[at+7] != message.rfn[7:0])
      hfh_log::error($sformatf("%s: rfn %0d, expected %0d (%s)", where, frame.data[at+7],
                               message.rfn[7:0], message.describe()));
    count_rfn(flow, message, frame.data[at+7]);
    if (frame.data[at+10] != (message.compressed ? {3'b100, 5'(message.mantissa)} :
                                                   {3'b000, 5'(message.width)}))
      hfh_log::error($sformatf("%s: format byte %02x (%s)", where, frame.data[at+10],
                               message.describe()));
    if (frame.data[at+11] != 8'(message.n_log2))
      hfh_log::error($sformatf("%s: log2 N byte %02x (%s)", where, frame.data[at+11],
                               message.describe()));

    // DATA
    for (int unsigned i = 0; i < message.data.size() && i + 8 < size; i++)
      if (frame.data[at+12+i] != message.data[i]) begin
        hfh_log::error($sformatf("%s: data byte %0d is %02x, expected %02x (%s)", where, i,
                                 frame.data[at+12+i], message.data[i], message.describe()));
        break;
      end

    // LATENCY
    if (message.last_sample_cycle != 0) begin
      longint unsigned leaving;
      leaving = frame.byte_cycle(at);
      if (leaving < message.last_sample_cycle)
        hfh_log::error($sformatf("%s: leaves before its last sample arrived", where));
      else if (leaving - message.last_sample_cycle > latency_max) begin
        latency_max = leaving - message.last_sample_cycle;
        latency_worst = message.describe();
      end
      latency_count++;
    end
    near_deadline[flow].push_back(frame.byte_cycle(at) + order_tolerance >=
                                  message.deadline_cycle);
    if (near_deadline[flow][$] && beat_may_count(frame.byte_cycle(at), '1)) late_possible[flow]++;
    judge_deadline(message, frame.byte_cycle(at));
    sent_log.push_back(message);
    sent_header.push_back(frame.byte_cycle(at));
    header_cycles[flow].push_back(frame.byte_cycle(at));
    if (frame.byte_cycle(at) - message.first_cycle >
        longint'(cfg.port[message.port].ul_ring_bfs + 2) * BF_CYCLES) begin
      held_past_ring++;
      held_example = message.describe();
    end
    check_pick_order(message, where);
    sent[flow]++;
    total_sent[flow]++;
    return common_header(model_revision, c_bit, model_type, model_size);
  endfunction

  // SETTING OF A FRAME
  // The tag decides where the first message starts, and that message's due
  // time bounds the oldest setting the frame can carry
  local function void pick_setting(hfh_eth_frame frame, string prefix);
    int unsigned first;
    int unsigned latest;
    int unsigned found;
    longint unsigned due;
    longint unsigned offer;
    bit has_tag;

    offer = offered.size() != 0 ? offered.pop_front() : frame.beat_cycle[0];
    has_tag = frame.data.size() >= 18 && get16(frame, 12) == 16'h8100;
    due = first_due(frame, has_tag ? 18 : 14);
    first = eth_index;
    while (first + 1 < eth_setting.size() && eth_from[first+1] <= due) first++;
    latest = first;
    while (latest + 1 < eth_setting.size() && eth_from[latest+1] < offer) latest++;
    if (latest > first) eth_open++;

    found = latest + 1;
    for (int unsigned i = first; i <= latest; i++)
      if (header_matches(frame, eth_setting[i])) begin
        found = i;
        break;
      end
    if (found > latest) begin
      hfh_log::error($sformatf("%s: Ethernet header matches no setting from %0d to %0d (first message due in cycle %0d, first beat offered in cycle %0d)",
                               prefix, first, latest, due, offer));
      found = latest;
    end
    if (found != eth_index) eth_changes++;
    eth_index = found;
    eth = eth_setting[found];

    // Appends and message headers up to the last beat
    eth_last = found;
    while (eth_last + 1 < eth_setting.size() && eth_from[eth_last+1] < frame.beat_cycle[$])
      eth_last++;
  endfunction

  // A message joins the frame once it is due and before the header ahead of
  // it leaves, under the MAX_DATA_FIELD of that moment
  local function void check_append(string prefix, int unsigned position, int unsigned length,
                                   longint unsigned previous_beat);
    int unsigned first;
    int unsigned latest;
    int unsigned largest;
    if (message_due >= previous_beat) begin
      hfh_log::error($sformatf("%s message %0d: due in cycle %0d, appended after the header before it left in cycle %0d",
                               prefix, position, message_due, previous_beat));
      return;
    end
    first = eth_index;
    while (first + 1 < eth_setting.size() && eth_from[first+1] <= message_due) first++;
    latest = first;
    while (latest + 1 < eth_setting.size() && eth_from[latest+1] < previous_beat) latest++;
    largest = 0;
    for (int unsigned i = first; i <= latest; i++)
      if (eth_setting[i].max_data_field > largest) largest = eth_setting[i].max_data_field;
    if (length > largest)
      hfh_log::error($sformatf("%s message %0d: ends at data byte %0d, over MAX_DATA_FIELD %0d (settings %0d to %0d, due in cycle %0d, header before it in cycle %0d)",
                               prefix, position, length, largest, first, latest, message_due,
                               previous_beat));
  endfunction

  local function bit header_matches(hfh_eth_frame frame, hfh_eth_cfg_t setting);
    int unsigned header;
    header = setting.vlan_enable ? 18 : 14;
    if (frame.data.size() < header) return 1'b0;
    if ({frame.data[0], frame.data[1], frame.data[2], frame.data[3], frame.data[4],
         frame.data[5]} != setting.dest_mac) return 1'b0;
    if ({frame.data[6], frame.data[7], frame.data[8], frame.data[9], frame.data[10],
         frame.data[11]} != setting.src_mac) return 1'b0;
    if (setting.vlan_enable && (get16(frame, 12) != 16'h8100 ||
                                get16(frame, 14) != setting.vlan_tci)) return 1'b0;
    return get16(frame, header - 2) == setting.ethertype;
  endfunction

  // Last beat of the last BF of the frame's first message, 0 when unknown
  local function longint unsigned first_due(hfh_eth_frame frame, int unsigned header);
    int unsigned flow;
    if (frame.data.size() < header + ECPRI_HDR_BYTES + MSG_HDR_BYTES) return 0;
    flow = frame.data[header+4];
    if (flow >= NUM_FLOWS) return 0;
    foreach (model.expected[flow][i])
      if (model.expected[flow][i].z == frame.data[header+8] &&
          model.expected[flow][i].x == frame.data[header+9])
        return model.expected[flow][i].due_cycle;
    return 0;
  endfunction

  local function int unsigned largest_data_field();
    int unsigned largest;
    largest = eth.max_data_field;
    for (int unsigned i = eth_index; i <= eth_last && i < eth_setting.size(); i++)
      if (eth_setting[i].max_data_field > largest) largest = eth_setting[i].max_data_field;
    return largest;
  endfunction

  local function bit header_allowed(bit [3:0] revision, bit [7:0] kind);
    if (eth_setting.size() == 0) return revision == eth.revision && kind == eth.type_iq;
    for (int unsigned i = eth_index; i <= eth_last; i++)
      if (eth_setting[i].revision == revision && eth_setting[i].type_iq == kind) return 1'b1;
    return 1'b0;
  endfunction

  // Ethernet writes from here on are tracked, the present setting first
  function void eth_track();
    eth_setting = {cfg.eth};
    eth_from = {0};
    eth_index = 0;
    eth_last = 0;
  endfunction

  // cfg.eth after a write whose first access cycle is given
  function void eth_written(longint unsigned cycle);
    eth_setting.push_back(cfg.eth);
    eth_from.push_back(cycle);
  endfunction

  local function void count_rfn(int unsigned flow, hfh_ul_message message, bit [7:0] field);
    if (!message.rfn_known) begin
      rfn_unchecked[flow]++;
      rfn_last_checked[flow] = 1'b0;
      return;
    end
    rfn_checked[flow]++;
    if (rfn_last_checked[flow] && rfn_last_field[flow] == 8'd255 &&
        rfn_last_z[flow] == Z_W'(Z_COUNT - 1) && field == 8'd0 && message.z == 0 &&
        message.x == 0)
      rfn_wraps[flow]++;
    rfn_last_checked[flow] = 1'b1;
    rfn_last_field[flow] = field;
    rfn_last_z[flow] = message.z;
  endfunction

  // Messages sure to have been picked after their deadline, per flow, from the
  // messages sent since the last reset or clear. A message counts when the
  // bytes of messages ahead of it in deadline order (ties to the lower flow)
  // whose headers left more than a BF after its deadline exceed the staging.
  // Messages join a tree of byte sums by deadline rank, latest header first,
  // while the limits are taken latest first. A double loop over the messages
  // would take far longer than the simulation of a whole radio frame.
  localparam int unsigned INDEX_W = 24;

  static function longint unsigned deadline_key(hfh_ul_message message);
    return message.deadline_cycle << FLOW_W | longint'(message.flow);
  endfunction

  // Keys strictly below key in the sorted keys
  static function int unsigned rank(const ref longint unsigned keys[$], longint unsigned key);
    int unsigned low;
    int unsigned high;
    low = 0;
    high = keys.size();
    while (low < high) begin
      int unsigned middle;
      middle = (low + high) / 2;
      if (keys[middle] < key) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function void count_late_sure();
    longint unsigned keys[$];
    longint unsigned by_header[$];
    longint unsigned by_limit[$];
    longint unsigned tree[];
    int unsigned added;

    foreach (late_sure[f]) begin
      late_sure[f] = 0;
      sure_late_beat[f].delete();
    end
    foreach (sent_log[i]) begin
      keys.push_back(deadline_key(sent_log[i]));
      by_header.push_back(sent_header[i] << INDEX_W | longint'(i));
      by_limit.push_back((sent_log[i].deadline_cycle + BF_CYCLES) << INDEX_W | longint'(i));
    end
    keys.sort();
    by_header.rsort();
    by_limit.rsort();
    tree = new[keys.size() + 1];

    added = 0;
    foreach (by_limit[q]) begin
      int unsigned index;
      longint unsigned after;
      longint unsigned waiting;
      index = int'(by_limit[q] & ((64'd1 << INDEX_W) - 1));
      after = by_limit[q] >> INDEX_W;

      // Messages whose header left after the limit
      while (added < by_header.size() && (by_header[added] >> INDEX_W) > after) begin
        int unsigned other;
        hfh_ul_message message;
        other = int'(by_header[added] & ((64'd1 << INDEX_W) - 1));
        message = sent_log[other];
        for (int unsigned node = rank(keys, deadline_key(message)) + 1; node < tree.size();
             node += node & -node)
          tree[node] += ECPRI_HDR_BYTES + MSG_HDR_BYTES + message.data.size();
        added++;
      end

      waiting = 0;
      for (int unsigned node = rank(keys, deadline_key(sent_log[index])); node > 0;
           node -= node & -node)
        waiting += tree[node];
      if (waiting <= staging_bytes) continue;
      sure_late_beat[sent_log[index].flow].push_back(sent_header[index]);
      if (beat_must_count(sent_header[index], '1)) late_sure[sent_log[index].flow]++;
    end
  endfunction

  // A message sent after another must not have been due earlier with an earlier
  // deadline, or the scheduler passed it over. A flow's next message is picked
  // five cycles after the flow's previous pick at the earliest, so the four
  // messages picked next after that pick, one a cycle, may pass it whatever
  // their deadlines.
  local function void check_pick_order(hfh_ul_message message, string where);
    int previous;
    if (!check_order) return;
    previous = -1;
    foreach (recent[i]) if (recent[i].flow == message.flow) previous = i;
    if (message.fate == UL_SEND) foreach (recent[i]) begin
      hfh_ul_message earlier;
      earlier = recent[i];
      if (earlier.fate != UL_SEND) continue;
      if (previous >= 0 && i > previous && i - previous <= 4) continue;
      if (message.due_cycle + order_tolerance < earlier.due_cycle &&
          message.deadline_cycle + order_tolerance < earlier.deadline_cycle) begin
        order_errors++;
        hfh_log::error($sformatf("%s: %s sent after %s, due %0d and %0d cycles earlier", where,
                                 message.describe(), earlier.describe(),
                                 earlier.due_cycle - message.due_cycle,
                                 earlier.deadline_cycle - message.deadline_cycle));
        break;
      end
    end
    recent.push_back(message);
    if (recent.size() > 256) void'(recent.pop_front());
  endfunction

  // Local BF of a cycle, counted from the last radio frame pulse
  function longint local_bf(longint unsigned cycle);
    longint delta;
    delta = longint'(cycle) - longint'(timing.lock_cycle);
    if (delta >= 0) return delta / BF_CYCLES;
    return -((BF_CYCLES - 1 - delta) / BF_CYCLES);
  endfunction

  local function void judge_deadline(hfh_ul_message message, longint unsigned beat);
    longint deadline;
    longint taken;
    bit sure;
    if (timing == null || !timing.locked || timing.resyncs != 0) begin
      sure = 1'b0;
    end else begin
      deadline = local_bf(message.due_cycle) +
          longint'((message.deadline_cycle - message.due_cycle) / BF_CYCLES);
      taken = local_bf(beat);
      if (taken == deadline) begin
        edge_beat[message.flow].push_back(beat);
        edge_text[message.flow].push_back($sformatf(
            "%s, %s in cycle %0d (local BF %0d), last beat %0d (%0d), first byte %0d (%0d), %s %0d",
            message.describe(), "last container bits", message.last_sample_cycle,
            local_bf(message.last_sample_cycle), message.due_cycle,
            local_bf(message.due_cycle), beat, taken, "deadline at least", deadline));
      end
      if (taken <= deadline) return;
      sure = taken > deadline + 1;
    end
    late_beat[message.flow].push_back(beat);
    late_sure_beat[message.flow].push_back(sure);
    if (beat_may_count(beat, '1)) deadline_hi[message.flow]++;
    if (sure && beat_must_count(beat, '1)) deadline_lo[message.flow]++;
  endfunction

  // A message whose first-byte beat was taken in cycle beat must be, or may
  // be, in a SENT or DEADLINE read whose access phase begins in cycle access
  function bit beat_must_count(longint unsigned beat, longint unsigned access);
    if (cleared && beat + EVENT_FIRST <= clear_cycle) return 1'b0;
    return beat + EVENT_LAST + READ_LAG <= access;
  endfunction

  function bit beat_may_count(longint unsigned beat, longint unsigned access);
    if (cleared && beat + EVENT_LAST <= clear_cycle) return 1'b0;
    return beat + EVENT_FIRST < access;
  endfunction

  // DEADLINE by local BF for a read whose access phase begins in cycle access
  function void deadline_range(int unsigned flow, longint unsigned access,
                               output int unsigned lo, output int unsigned hi);
    lo = 0;
    hi = 0;
    foreach (late_beat[flow][i]) begin
      if (beat_may_count(late_beat[flow][i], access)) hi++;
      if (late_sure_beat[flow][i] && beat_must_count(late_beat[flow][i], access)) lo++;
    end
  endfunction

  // DEADLINE by the deadline cycle and the staging for the same read, once
  // count_late_sure has run
  function void late_range(int unsigned flow, longint unsigned access, output int unsigned lo,
                           output int unsigned hi);
    lo = 0;
    hi = 0;
    foreach (header_cycles[flow][i])
      if (near_deadline[flow][i] && beat_may_count(header_cycles[flow][i], access)) hi++;
    foreach (sure_late_beat[flow][i]) if (beat_must_count(sure_late_beat[flow][i], access)) lo++;
  endfunction

  function void dropped_range(int unsigned flow, longint unsigned access, output int unsigned lo,
                              output int unsigned hi);
    lo = 0;
    hi = 0;
    foreach (drop_due[flow][i]) begin
      if (drop_due[flow][i] > access) continue;
      hi++;
      if (drop_sure[flow][i] && drop_before[flow][i] + drop_after + READ_LAG <= access) lo++;
    end
  endfunction

  // Skip the flow's owed messages up to this one, each skip must be allowed
  local function hfh_ul_message match(int unsigned flow, bit [Z_W-1:0] z, bit [X_W-1:0] x,
                                      string where, longint unsigned header);
    while (model.expected[flow].size() != 0) begin
      hfh_ul_message head;
      head = model.expected[flow].pop_front();
      if (head.z == z && head.x == x) begin
        if (head.fate == UL_DROP)
          hfh_log::error($sformatf("%s: sent although it must be dropped, %s (%s)", where,
                                   head.reason, head.describe()));
        return head;
      end
      skipped(head, header);
    end
    hfh_log::error($sformatf("%s: flow %0d Z %0d X %0d is not owed", where, flow, z, x));
    return null;
  endfunction

  local function void skipped(hfh_ul_message head, longint unsigned header);
    if (verbose)
      hfh_log::info($sformatf("not sent: %s, first beat in cycle %0d, %s", head.describe(),
                              head.first_cycle, head.reason));
    if (head.fate == UL_SEND)
      hfh_log::error($sformatf("uplink message missing: %s", head.describe()));
    if (head.drop_counted && head.epoch == model.epoch) dropped_min[head.flow]++;
    dropped_max[head.flow]++;
    if (head.fate != UL_SEND) begin
      drop_due[head.flow].push_back(head.due_cycle);
      drop_before[head.flow].push_back(header);
      drop_sure[head.flow].push_back(head.drop_counted && head.epoch == model.epoch);
    end
  endfunction

  // Owed messages left at the end, and groups the model saw only in part
  function void drain();
    foreach (model.expected[f]) begin
      while (model.expected[f].size() != 0) skipped(model.expected[f].pop_front(), hfh_log::cycle);
      dropped_max[f] += model.drop_slack[f];
      model.drop_slack[f] = 0;
    end
  endfunction

  local function string common_header(int unsigned revision, bit c_bit, int unsigned kind,
                                      int unsigned size);
    return $sformatf("{\"revision\": %0d, \"c\": %0d, \"type\": %0d, \"size\": %0d}", revision,
                     c_bit, kind, size);
  endfunction

  function void close();
    if (dump != 0) $fclose(dump);
    dump = 0;
  endfunction

  // Counters cleared in cycle, the first access cycle of the write. SENT and
  // DEADLINE keep every message and apply the clear at each read, because a
  // message sent shortly before the clear may still count after it.
  function void counters_cleared(longint unsigned cycle);
    cleared = 1'b1;
    clear_cycle = cycle;
    foreach (late_possible[f]) begin
      late_possible[f] = 0;
      foreach (header_cycles[f][i])
        if (near_deadline[f][i] && beat_may_count(header_cycles[f][i], '1)) late_possible[f]++;
      late_sure[f] = 0;
      deadline_lo[f] = 0;
      deadline_hi[f] = 0;
      foreach (late_beat[f][i]) begin
        if (beat_may_count(late_beat[f][i], '1)) deadline_hi[f]++;
        if (late_sure_beat[f][i] && beat_must_count(late_beat[f][i], '1)) deadline_lo[f]++;
      end
      drop_due[f].delete();
      drop_before[f].delete();
      drop_sure[f].delete();
    end
  endfunction

  // SENT for a read whose access phase begins in cycle access
  function void sent_range(int unsigned flow, longint unsigned access, output int unsigned lo,
                           output int unsigned hi);
    lo = 0;
    hi = 0;
    foreach (header_cycles[flow][i]) begin
      if (beat_must_count(header_cycles[flow][i], access)) lo++;
      if (beat_may_count(header_cycles[flow][i], access)) hi++;
    end
  endfunction

  function real latency_ns();
    return real'(latency_max) * 2.993;
  endfunction
endclass
