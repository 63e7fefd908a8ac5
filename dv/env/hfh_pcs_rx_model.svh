typedef enum {
  BEATS_BACK_TO_BACK,  // m beats in the first m cycles of the BF
  BEATS_RANDOM         // m distinct random cycles within the BF
} hfh_beat_spacing_e;

// One BF as the PCS model sent it
class hfh_cpri_bf;
  int unsigned       port;
  int unsigned       option;
  int unsigned       mult;
  longint unsigned   index;  // BFs sent by this port since the model started
  bit [RFN_W-1:0]    rfn;
  bit [Z_W-1:0]      z;
  bit [X_W-1:0]      x;
  bit                complete;  // every beat sent with sync held
  bit                in_sequence;  // Z and X follow the previous BF sent
  byte unsigned      iq[$];  // 15m bytes of the IQ data block
  byte unsigned      word0[$];  // m bytes of word 0, the control word first
  longint unsigned   beat_cycle[$];

  // Cycle of the beat that carries IQ bit position
  function longint unsigned iq_bit_cycle(int unsigned position);
    int unsigned beat;
    beat = (8 * mult + position) / BEAT_W;
    if (beat >= beat_cycle.size()) return beat_cycle[beat_cycle.size()-1];
    return beat_cycle[beat];
  endfunction
endclass

virtual class hfh_bf_listener;
  pure virtual function void bf_done(hfh_cpri_bf bf);

  virtual function void sync_changed(int unsigned port, bit sync);
  endfunction
endclass

// STANDARD SUCCESSOR
function automatic void hfh_next_bf(inout bit [RFN_W-1:0] rfn, inout bit [Z_W-1:0] z,
                                    inout bit [X_W-1:0] x);
  if (x == 8'd255) begin
    x = 0;
    if (z == Z_W'(Z_COUNT - 1)) begin
      z = 0;
      rfn = rfn + 1'b1;
    end else begin
      z = z + 1'b1;
    end
  end else begin
    x = x + 1'b1;
  end
endfunction

class hfh_pcs_rx_model extends hfh_component;
  virtual hfh_top_if vif;
  int unsigned       port;
  hfh_rng            rng;
  hfh_bf_listener    listeners[$];

  // CONFIGURATION
  int unsigned       option = 1;
  int unsigned       mult = 1;
  int unsigned       tcw_bytes = 1;
  hfh_beat_spacing_e spacing = BEATS_RANDOM;
  bit                running;
  longint unsigned   window_start;  // cycle 0 of the BF being sent

  // LINE STATE
  bit                sync;
  bit                sync_driven;  // level on the pin, to notify changes
  bit [RFN_W-1:0]    rfn;  // numbering of the next BF window
  bit [Z_W-1:0]      z;
  bit [X_W-1:0]      x;
  bit                have_previous;
  bit [RFN_W-1:0]    previous_rfn;
  bit [Z_W-1:0]      previous_z;
  bit [X_W-1:0]      previous_x;
  longint unsigned   bf_count;

  // CURRENT BF
  hfh_cpri_bf        current;
  byte unsigned      line[$];  // 16m bytes of the BF
  int unsigned       offsets[$];  // beat cycles within the window
  int unsigned       beat;

  // INJECTIONS
  longint unsigned   sync_loss_at;  // cycle at which sync falls, 0 for none
  int unsigned       sync_loss_cycles;
  longint unsigned   sync_back_at;
  int unsigned       jump_bfs;  // extra BFs skipped before the next BF
  bit                sync_returns = 1'b1;  // sync comes back after a loss
  int unsigned       stats_sync_losses;
  int unsigned       stats_jumps;

  function new(virtual hfh_top_if vif, int unsigned port, int unsigned seed);
    super.new($sformatf("pcs_rx%0d", port));
    this.vif = vif;
    this.port = port;
    rng = new(seed, 100 + port);
  endfunction

  function void add_listener(hfh_bf_listener listener);
    listeners.push_back(listener);
  endfunction

  // Start sending BFs of the given numbering, the first at the given cycle
  function void start(int unsigned option, longint unsigned cycle, bit [RFN_W-1:0] rfn,
                      bit [Z_W-1:0] z, bit [X_W-1:0] x);
    this.option = option;
    mult = option_mult(OPTION_W'(option));
    tcw_bytes = option_tcw_bytes(OPTION_W'(option));
    this.rfn = rfn;
    this.z = z;
    this.x = x;
    window_start = cycle;
    running = 1'b1;
    sync = 1'b1;
    have_previous = 1'b0;
    current = null;
  endfunction

  // Stop at the end of the BF being sent
  function void stop();
    running = 1'b0;
  endfunction

  // Sync falls at the given cycle and returns after the given number of cycles,
  // at the next BF window, which keeps the numbering of real time.
  function void lose_sync(longint unsigned cycle, int unsigned cycles);
    sync_loss_at = cycle;
    sync_loss_cycles = cycles;
  endfunction

  // The next BF skips this many BFs of numbering
  function void jump(int unsigned bfs);
    jump_bfs = bfs;
  endfunction

  function byte unsigned control_byte(bit [RFN_W-1:0] rfn, bit [Z_W-1:0] z, bit [X_W-1:0] x);
    case (x)
      8'd0:    return 8'hBC;
      8'd64:   return z;
      8'd128:  return rfn[7:0];
      8'd192:  return {4'h0, rfn[11:8]};
      default: return rng.byte_value();
    endcase
  endfunction

  local function void choose_offsets();
    int unsigned pool[BF_CYCLES];
    offsets.delete();
    if (spacing == BEATS_BACK_TO_BACK) begin
      for (int unsigned i = 0; i < mult; i++) offsets.push_back(i);
      return;
    end
    foreach (pool[i]) pool[i] = i;
    for (int unsigned i = 0; i < mult; i++) begin
      int unsigned pick;
      int unsigned keep;
      pick = rng.range(i, BF_CYCLES - 1);
      keep = pool[i];
      pool[i] = pool[pick];
      pool[pick] = keep;
      offsets.push_back(pool[i]);
    end
    offsets.sort();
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
    if (have_previous) begin
      bit [RFN_W-1:0] expected_rfn;
      bit [Z_W-1:0] expected_z;
      bit [X_W-1:0] expected_x;
      expected_rfn = previous_rfn;
      expected_z = previous_z;
      expected_x = previous_x;
      hfh_next_bf(expected_rfn, expected_z, expected_x);
      current.in_sequence = (expected_z == z) && (expected_x == x);
    end
    line.delete();
    line.push_back(control_byte(rfn, z, x));
    for (int unsigned i = 1; i < 16 * mult; i++) line.push_back(rng.byte_value());
    for (int unsigned i = 0; i < 15 * mult; i++) current.iq.push_back(line[mult+i]);
    for (int unsigned i = 0; i < mult; i++) current.word0.push_back(line[i]);
    choose_offsets();
    beat = 0;
  endfunction

  local function void end_bf();
    have_previous = 1'b1;
    previous_rfn = current.rfn;
    previous_z = current.z;
    previous_x = current.x;
    foreach (listeners[i]) listeners[i].bf_done(current);
    current = null;
  endfunction

  local function void advance_window();
    window_start += BF_CYCLES;
    hfh_next_bf(rfn, z, x);
    while (jump_bfs != 0) begin
      hfh_next_bf(rfn, z, x);
      jump_bfs--;
      if (jump_bfs == 0) stats_jumps++;
    end
  endfunction

  virtual function void drive(longint unsigned cycle);
    bit valid;
    bit start;
    bit [Z_W-1:0] start_z;
    bit [X_W-1:0] start_x;
    valid = 1'b0;
    start = 1'b0;
    start_z = Z_W'(cycle);
    start_x = X_W'(cycle >> 3);

    // SYNC
    if (sync_loss_at != 0 && cycle == sync_loss_at) begin
      sync = 1'b0;
      sync_loss_at = 0;
      sync_back_at = cycle + sync_loss_cycles;
      stats_sync_losses++;
      if (current != null) begin
        current.complete = 1'b0;
        end_bf();
      end
    end
    if (!sync && running && cycle >= sync_back_at && cycle == window_start) sync = 1'b1;

    // BEATS
    if (running && cycle == window_start + BF_CYCLES) advance_window();
    if (sync_returns && !sync && running && cycle >= sync_back_at && cycle == window_start)
      sync = 1'b1;
    if (current == null && running && sync && cycle == window_start) begin_bf();
    if (current != null && beat < mult && cycle == window_start + offsets[beat]) begin
      bit [BEAT_W-1:0] data;
      for (int unsigned i = 0; i < BEAT_BYTES; i++) data[8*i+:8] = line[BEAT_BYTES*beat+i];
      vif.pcs_hfh_rx_data[port] = data;
      valid = 1'b1;
      start = (beat == 0);
      if (start) begin
        start_z = current.z;
        start_x = current.x;
      end
      current.beat_cycle.push_back(cycle);
      beat++;
      if (beat == mult) end_bf();
    end

    vif.pcs_hfh_rx_valid[port] = valid;
    vif.pcs_hfh_rx_bf_start[port] = start;
    vif.pcs_hfh_rx_z[port] = start_z;
    vif.pcs_hfh_rx_x[port] = start_x;
    vif.pcs_hfh_rx_sync[port] = sync;
    if (sync != sync_driven) foreach (listeners[i]) listeners[i].sync_changed(port, sync);
    sync_driven = sync;
  endfunction

  virtual function void report();
    hfh_log::info($sformatf("%s: %0d BFs, %0d sync losses, %0d jumps", name, bf_count,
                            stats_sync_losses, stats_jumps));
  endfunction
endclass
