// Samples for one container of a CPRI receive port
class comp_sample_source;
  int unsigned width;
  int unsigned samples;  // k per BF
  int unsigned offset;  // IQ bit offset of the container
  hfh_rng      rng;

  // Shaped random values: the magnitude changes every few samples so that
  // blocks see every exponent
  int unsigned scale_left;
  int unsigned scale_bits;

  // Samples from a file, repeated when they run out
  bit          from_file;
  int          file_i[$];
  int          file_q[$];
  int unsigned position;

  function new(int unsigned width, int unsigned samples, int unsigned offset, hfh_rng rng);
    this.width = width;
    this.samples = samples;
    this.offset = offset;
    this.rng = rng;
  endfunction

  function int shaped();
    int value;
    if (scale_left == 0) begin
      scale_left = rng.range(1, 16);
      scale_bits = rng.chance(20) ? width - 1 : rng.range(0, width - 1);
    end
    if (scale_bits == width - 1 && rng.chance(10))
      return rng.chance(50) ? (1 << (width - 1)) - 1 : -(1 << (width - 1));
    value = int'(rng.range(0, (1 << (scale_bits + 1)) - 1)) - (1 << scale_bits);
    return value;
  endfunction

  function void next(output int i_value, output int q_value);
    if (from_file) begin
      i_value = file_i[position % file_i.size()];
      q_value = file_q[position % file_q.size()];
    end else begin
      if (scale_left != 0) scale_left--;
      i_value = shaped();
      q_value = shaped();
    end
    position++;
  endfunction
endclass

// CPRI receive port driven with chosen samples. It overrides the pins of the
// environment's PCS model for its port, which must stay stopped, and sends
// back-to-back beats without faults.
class comp_iq_source extends hfh_component;
  virtual hfh_top_if   vif;
  int unsigned         port;
  hfh_rng              rng;
  hfh_bf_listener      listeners[$];
  comp_sample_source   containers[$];
  int                  log_file;  // first sample number of every BF, 0 for none

  int unsigned         option;
  int unsigned         mult;
  bit                  running;
  bit                  started;
  longint unsigned     window_start;
  bit [RFN_W-1:0]      rfn;
  bit [Z_W-1:0]        z;
  bit [X_W-1:0]        x;
  longint unsigned     bf_count;
  hfh_cpri_bf          current;
  byte unsigned        line[$];
  int unsigned         beat;

  function new(virtual hfh_top_if vif, int unsigned port, int unsigned seed);
    super.new($sformatf("iq_source%0d", port));
    this.vif = vif;
    this.port = port;
    rng = new(seed, 600 + port);
  endfunction

  function comp_sample_source add(int unsigned width, int unsigned samples, int unsigned offset);
    comp_sample_source source;
    source = new(width, samples, offset, rng);
    containers.push_back(source);
    return source;
  endfunction

  function void start(int unsigned option, longint unsigned cycle, bit [RFN_W-1:0] rfn,
                      bit [Z_W-1:0] z, bit [X_W-1:0] x);
    this.option = option;
    mult = option_mult(OPTION_W'(option));
    this.rfn = rfn;
    this.z = z;
    this.x = x;
    window_start = cycle;
    running = 1'b1;
    current = null;
    if (!started) foreach (listeners[i]) listeners[i].sync_changed(port, 1'b1);
    started = 1'b1;
  endfunction

  function void stop();
    running = 1'b0;
  endfunction

  local function void begin_bf();
    current = new();
    current.port = port;
    current.option = option;
    current.mult = mult;
    current.index = bf_count++;
    current.rfn = rfn;
    current.z = z;
    current.x = x;
    current.complete = 1'b1;
    current.in_sequence = 1'b1;
    line.delete();
    case (x)
      8'd0:    line.push_back(8'hBC);
      8'd64:   line.push_back(z);
      8'd128:  line.push_back(rfn[7:0]);
      8'd192:  line.push_back({4'h0, rfn[11:8]});
      default: line.push_back(rng.byte_value());
    endcase
    for (int unsigned i = 1; i < 16 * mult; i++) line.push_back(rng.byte_value());
    for (int unsigned i = 0; i < mult; i++) current.word0.push_back(line[i]);

    // Containers over the random IQ bytes
    foreach (containers[c]) begin
      comp_sample_source source;
      source = containers[c];
      if (log_file != 0 && c == 0)
        $fdisplay(log_file, "%0d %0d %0d %0d", rfn, z, x, source.position);
      for (int unsigned s = 0; s < source.samples; s++) begin
        int i_value;
        int q_value;
        int unsigned base;
        source.next(i_value, q_value);
        base = 8 * mult + source.offset + 2 * source.width * s;
        for (int unsigned j = 0; j < source.width; j++) begin
          hfh_put_bit(line, base + 2 * j, i_value[j]);
          hfh_put_bit(line, base + 2 * j + 1, q_value[j]);
        end
      end
    end
    for (int unsigned i = 0; i < 15 * mult; i++) current.iq.push_back(line[mult+i]);
    beat = 0;
  endfunction

  virtual function void drive(longint unsigned cycle);
    bit valid;
    bit first;
    if (!started) return;
    valid = 1'b0;
    first = 1'b0;
    if (running && cycle == window_start + BF_CYCLES) begin
      window_start += BF_CYCLES;
      hfh_next_bf(rfn, z, x);
    end
    if (current == null && running && cycle == window_start) begin_bf();
    if (current != null && cycle == window_start + beat) begin
      bit [BEAT_W-1:0] data;
      for (int unsigned i = 0; i < BEAT_BYTES; i++) data[8*i+:8] = line[BEAT_BYTES*beat+i];
      vif.pcs_hfh_rx_data[port] = data;
      valid = 1'b1;
      first = beat == 0;
      current.beat_cycle.push_back(cycle);
      beat++;
      if (beat == mult) begin
        foreach (listeners[i]) listeners[i].bf_done(current);
        current = null;
      end
    end
    vif.pcs_hfh_rx_valid[port] = valid;
    vif.pcs_hfh_rx_bf_start[port] = first;
    vif.pcs_hfh_rx_z[port] = z;
    vif.pcs_hfh_rx_x[port] = x;
    vif.pcs_hfh_rx_sync[port] = 1'b1;
  endfunction
endclass

// Samples of one container as they leave a CPRI transmit port, one line per
// BF: rfn, Z, X, then I and Q of every sample
class comp_tx_capture extends hfh_component;
  virtual hfh_top_if vif;
  int unsigned       port;
  int unsigned       mult;
  int unsigned       width;
  int unsigned       samples;
  int unsigned       offset;
  int                file;
  int unsigned       bfs;
  hfh_timing_model   timing;
  longint            tx_offset;
  bit                active;
  int unsigned       beats;
  int unsigned       bf_z;
  int unsigned       bf_x;
  byte unsigned      bytes[$];

  function new(virtual hfh_top_if vif, int unsigned port, hfh_timing_model timing);
    super.new($sformatf("tx_capture%0d", port));
    this.vif = vif;
    this.port = port;
    this.timing = timing;
  endfunction

  function void open(string path, int unsigned option, int unsigned width, int unsigned samples,
                     int unsigned offset, longint tx_offset);
    mult = option_mult(OPTION_W'(option));
    this.width = width;
    this.samples = samples;
    this.offset = offset;
    this.tx_offset = tx_offset;
    file = $fopen(path, "w");
    if (file == 0) hfh_log::error($sformatf("cannot open %s", path));
  endfunction

  function void close();
    if (file != 0) $fclose(file);
    file = 0;
  endfunction

  virtual function void sample(longint unsigned cycle);
    bit [BEAT_W-1:0] data;
    if (file == 0 || vif.rst_n !== 1'b1 || vif.hfh_pcs_tx_valid[port] !== 1'b1) return;
    data = vif.hfh_pcs_tx_data[port];
    if (vif.hfh_pcs_tx_bf_start[port]) begin
      active = 1'b1;
      beats = 0;
      bytes.delete();
      bf_z = vif.hfh_pcs_tx_z[port];
      bf_x = vif.hfh_pcs_tx_x[port];
    end
    if (!active) return;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) bytes.push_back(data[8*i+:8]);
    beats++;
    if (beats == mult) begin
      active = 1'b0;
      write_bf(cycle - longint'(mult) + 1);
    end
  endfunction

  // The port's radio frame number follows from local time and the offset
  local function void write_bf(longint unsigned start_cycle);
    hfh_time_t now;
    string text;
    now = timing.local_time(start_cycle - longint'(tx_offset));
    text = $sformatf("%0d %0d %0d", now.rfn, bf_z, bf_x);
    for (int unsigned s = 0; s < samples; s++) begin
      int i_value;
      int q_value;
      int unsigned base;
      base = 8 * mult + offset + 2 * width * s;
      i_value = 0;
      q_value = 0;
      for (int unsigned j = 0; j < width; j++) begin
        i_value[j] = hfh_get_bit(bytes, base + 2 * j);
        q_value[j] = hfh_get_bit(bytes, base + 2 * j + 1);
      end
      if (i_value[width-1]) i_value -= 1 << width;
      if (q_value[width-1]) q_value -= 1 << width;
      text = {text, $sformatf(" %0d %0d", i_value, q_value)};
    end
    $fdisplay(file, "%s", text);
    bfs++;
  endfunction
endclass

// Uplink frames sent back into the MAC receive port. Every message becomes a
// downlink message of the same flow for the same BF, so the downlink model
// checks the playout against the data that the uplink sent.
class comp_loop extends hfh_frame_listener;
  dl_env           dl;
  hfh_cfg          cfg;
  longint          delay = 40;  // cycles from tlast out to the first beat in
  int unsigned     frames;
  int unsigned     messages;

  function new(dl_env dl, hfh_cfg cfg);
    this.dl = dl;
    this.cfg = cfg;
  endfunction

  // Absolute BF of a message on the flow's transmit port, nearest to now
  function longint target_bf(int port, int rfn8, int z, int x);
    longint now_bf;
    longint best;
    now_bf = dl.time_base.port_bf_at(port, longint'(hfh_log::cycle));
    best = -1;
    for (int lap = -1; lap <= 1; lap++) begin
      longint rfn;
      longint candidate;
      rfn = longint'(dl_abs_rfn(now_bf) & ~'hff) + rfn8 + 256 * lap;
      candidate = dl_abs_bf(rfn, z, x);
      if (dl_abs_rfn(now_bf) < 256 && lap < 0) continue;
      if (best < 0 || (candidate > now_bf ? candidate - now_bf : now_bf - candidate) <
                      (best > now_bf ? best - now_bf : now_bf - best))
        best = candidate;
    end
    return best;
  endfunction

  virtual function void frame_done(hfh_eth_frame frame);
    dl_frame looped;
    int unsigned at;
    bit more;
    looped = dl.model.new_frame();
    at = cfg.eth_header_bytes();
    more = 1'b1;
    while (more && at + 12 <= frame.data.size()) begin
      dl_message message;
      int unsigned size;
      int flow;
      size = {frame.data[at+2], frame.data[at+3]};
      flow = frame.data[at+4] & 8'h3F;
      more = frame.data[at][0];
      message = new(dl.model.next_message_id++);
      message.flow = flow;
      message.port = dl.model.flows[flow].port;
      message.seq = {frame.data[at+5], frame.data[at+6]};
      message.abs_bf = target_bf(message.port, frame.data[at+7], frame.data[at+8],
                                 frame.data[at+9]);
      message.n_log2 = dl.model.flows[flow].n_log2;
      message.width = dl.model.flows[flow].width;
      message.samples = dl.model.flows[flow].samples;
      message.revision = frame.data[at][7:4];
      message.msg_type = frame.data[at+1];
      message.format_byte = frame.data[at+10];
      message.sent_n_log2 = frame.data[at+11];
      message.data = new[size > 8 ? size - 8 : 0];
      foreach (message.data[i]) message.data[i] = frame.data[at+12+i];
      dl.model.message_mantissa[message.id] = frame.data[at+10][7] ? frame.data[at+10][4:0] : 0;
      looped.add(message);
      messages++;
      at += 4 + size;
      while ((at - cfg.eth_header_bytes()) % 4 != 0) at++;
    end
    looped.due_cycle = longint'(hfh_log::cycle) + delay;
    dl.driver.push(looped);
    frames++;
  endfunction
endclass
