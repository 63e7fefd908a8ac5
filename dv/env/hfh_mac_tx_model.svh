// One frame as it left an AXI4-Stream port
class hfh_eth_frame;
  int unsigned     index;
  byte unsigned    data[$];
  longint unsigned beat_cycle[$];
  bit              bad;  // tuser, receive direction only

  function longint unsigned byte_cycle(int unsigned position);
    return beat_cycle[position / AXIS_BYTES];
  endfunction
endclass

virtual class hfh_frame_listener;
  pure virtual function void frame_done(hfh_eth_frame frame);
endclass

typedef enum {
  READY_ALWAYS,  // line rate only
  READY_RANDOM,  // line rate and random stalls
  READY_BURSTS   // line rate and long stalls of random length
} hfh_ready_mode_e;

class hfh_mac_tx_model extends hfh_component;
  virtual hfh_top_if vif;
  hfh_rng            rng;
  hfh_frame_listener listeners[$];

  // PACING
  // 50 Gb/s at 334.08 MHz is 18.708 bytes per cycle, kept in thousandths of a byte.
  int                credit_per_cycle = 18_708;
  bit                line_rate = 1'b1;
  int                credit;
  hfh_ready_mode_e   mode = READY_ALWAYS;
  int unsigned       stall_percent = 30;
  int unsigned       burst_min = 50;
  int unsigned       burst_max = 400;
  int unsigned       burst_gap = 2_000;
  bit                hold;  // stalled by the test
  longint unsigned   hold_until;  // stalled before this cycle
  int unsigned       stall_left;
  int unsigned       run_left;

  // STREAM STATE
  bit                ready;
  bit                previous_valid;
  bit                previous_ready;
  bit [AXIS_W-1:0]   previous_data;
  bit [AXIS_KEEP_W-1:0] previous_keep;
  bit                previous_last;
  hfh_eth_frame      frame;
  int unsigned       frames;
  int unsigned       truncated;
  longint unsigned   bytes;
  longint unsigned   busy_cycles;  // cycles inside a frame

  function new(virtual hfh_top_if vif, int unsigned seed);
    super.new("mac_tx");
    this.vif = vif;
    rng = new(seed, 200);
  endfunction

  function void add_listener(hfh_frame_listener listener);
    listeners.push_back(listener);
  endfunction

  function bit in_frame();
    return frame != null;
  endfunction

  local function bit stall_now();
    if (hold) return 1'b1;
    case (mode)
      READY_RANDOM: return rng.chance(stall_percent);
      READY_BURSTS: begin
        if (stall_left != 0) begin
          stall_left--;
          return 1'b1;
        end
        if (run_left != 0) begin
          run_left--;
          return 1'b0;
        end
        stall_left = rng.range(burst_min, burst_max);
        run_left = rng.range(burst_gap / 2, burst_gap);
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  virtual function void drive(longint unsigned cycle);
    if (credit < int'(AXIS_BYTES) * 1000) credit += credit_per_cycle;
    ready = cycle >= hold_until && !stall_now() && (!line_rate || credit >= 0);
    vif.mac_hfh_tx_tready = ready;
  endfunction

  virtual function void sample(longint unsigned cycle);
    bit valid;
    valid = vif.hfh_mac_tx_tvalid;
    if (vif.rst_n !== 1'b1) begin
      if (vif.hfh_mac_tx_tvalid !== 1'b0) hfh_log::error("mac_tx: tvalid not low during rst_n");
      return;
    end
    if ($isunknown(vif.hfh_mac_tx_tvalid)) begin
      hfh_log::error("mac_tx: tvalid is unknown");
      return;
    end

    // AXI4-STREAM RULES
    if (previous_valid && !previous_ready) begin
      if (!valid) hfh_log::error("mac_tx: tvalid fell while tready was low");
      else if (vif.hfh_mac_tx_tdata !== previous_data || vif.hfh_mac_tx_tkeep !== previous_keep ||
               vif.hfh_mac_tx_tlast !== previous_last)
        hfh_log::error("mac_tx: tdata, tkeep or tlast changed while tready was low");
    end
    if (frame != null && !valid && ready) hfh_log::error("mac_tx: tvalid low inside a frame");
    previous_valid = valid;
    previous_ready = ready;
    previous_data = vif.hfh_mac_tx_tdata;
    previous_keep = vif.hfh_mac_tx_tkeep;
    previous_last = vif.hfh_mac_tx_tlast;
    if (frame != null) busy_cycles++;
    if (!(valid && ready)) return;

    // BEAT
    if ($isunknown({vif.hfh_mac_tx_tkeep, vif.hfh_mac_tx_tlast}))
      hfh_log::error("mac_tx: tkeep or tlast unknown on a transfer");
    if (frame == null) begin
      frame = new();
      frame.index = frames;
    end
    frame.beat_cycle.push_back(cycle);
    check_keep(vif.hfh_mac_tx_tkeep, vif.hfh_mac_tx_tlast);
    for (int unsigned i = 0; i < AXIS_BYTES; i++) begin
      if (vif.hfh_mac_tx_tkeep[i]) begin
        if ($isunknown(vif.hfh_mac_tx_tdata[8*i+:8]))
          hfh_log::error($sformatf("mac_tx: frame %0d byte %0d unknown", frames,
                                   frame.data.size()));
        frame.data.push_back(vif.hfh_mac_tx_tdata[8*i+:8]);
        credit -= 1000;
      end
    end
    if (vif.hfh_mac_tx_tlast) begin
      credit -= 24_000;  // preamble, FCS and inter-frame gap
      bytes += frame.data.size();
      frames++;
      foreach (listeners[i]) listeners[i].frame_done(frame);
      frame = null;
    end
  endfunction

  local function void check_keep(bit [AXIS_KEEP_W-1:0] keep, bit last);
    bit [AXIS_KEEP_W:0] plus_one;
    if (!last) begin
      if (keep != '1) hfh_log::error($sformatf("mac_tx: tkeep %h before the last beat", keep));
      return;
    end
    plus_one = {1'b0, keep} + 1'b1;
    if (keep == 0 || (plus_one & {1'b0, keep}) != 0)
      hfh_log::error($sformatf("mac_tx: last tkeep %h not contiguous from byte 0", keep));
  endfunction

  virtual function void reset();
    if (frame != null) truncated++;
    frame = null;
    previous_valid = 1'b0;
    previous_ready = 1'b0;
  endfunction

  virtual function void report();
    hfh_log::info($sformatf("%s: %0d frames, %0d bytes, %0d cut by reset", name, frames, bytes,
                            truncated));
  endfunction
endclass
