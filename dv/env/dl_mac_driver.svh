typedef class dl_model;
typedef class dl_capture;

class dl_mac_driver extends hfh_component;
  virtual hfh_top_if vif;
  hfh_rng rng;
  dl_model model;
  dl_capture capture;
  dl_frame pending[$];  // sorted by due cycle
  dl_frame current;
  int beat_index;
  int gap_percent;  // chance of an idle cycle before a beat
  bit hold;  // no new frame starts

  // 50 Gb/s pacing, in thousandths of a byte per cycle, with 24 bytes of
  // preamble, FCS and gap per frame. Off, beats go back to back.
  bit line_rate;
  int credit_per_cycle = 18_708;
  int credit;
  int frames_sent;
  longint beats_sent;
  longint stall_cycles;  // tvalid high, tready low
  longint previous_tlast = -1_000_000;
  int previous_beats;
  longint worst_start;

  bit tvalid;
  bit [AXIS_W-1:0] tdata;
  bit [AXIS_KEEP_W-1:0] tkeep;
  bit tlast;
  bit tuser;

  bit trace;

  function new(virtual hfh_top_if vif, dl_model model, int unsigned seed);
    super.new("dl_mac_rx");
    trace = $test$plusargs("DL_TRACE");
    this.vif = vif;
    this.model = model;
    rng = new(seed, 300);
  endfunction

  function void push(dl_frame frame);
    int i = pending.size();
    frame.build();
    while (i > 0 && pending[i-1].due_cycle > frame.due_cycle) i--;
    pending.insert(i, frame);
  endfunction

  function bit idle();
    return current == null && pending.size() == 0;
  endfunction

  function void flush();
    pending.delete();
  endfunction

  virtual function void drive(longint unsigned cycle);
    if (credit < int'(AXIS_BYTES) * 1000) credit += credit_per_cycle;
    if (!tvalid && current == null && !hold && pending.size() > 0 &&
        pending[0].due_cycle <= longint'(cycle)) begin
      current = pending.pop_front();
      beat_index = 0;
    end
    if (!tvalid && current != null && !(gap_percent > 0 && rng.chance(gap_percent)) &&
        (!line_rate || credit >= 0)) begin
      current.beat(beat_index, tdata, tkeep, tlast);
      tuser = tlast && current.bad;
      tvalid = 1'b1;
    end
    vif.mac_hfh_rx_tvalid = tvalid;
    vif.mac_hfh_rx_tdata = tvalid ? tdata : '0;
    vif.mac_hfh_rx_tkeep = tvalid ? tkeep : '0;
    vif.mac_hfh_rx_tlast = tvalid && tlast;
    vif.mac_hfh_rx_tuser = tvalid && tuser;
  endfunction

  virtual function void sample(longint unsigned cycle);
    if (tvalid && vif.hfh_mac_rx_tready !== 1'b1 && vif.rst_n === 1'b1) begin
      stall_cycles++;
      if (current != null) current.queued = 1'b1;
    end
    if (vif.rst_n !== 1'b1 && vif.hfh_mac_rx_tready === 1'b1) begin
      hfh_log::error("dl: hfh_mac_rx_tready high while rst_n is low");
    end
    if (!(tvalid && vif.hfh_mac_rx_tready === 1'b1)) return;
    if (beat_index == 0) begin
      current.first_cycle = longint'(cycle);
      // The previous frame may still be in the ingress FIFO
      if (current.first_cycle < previous_tlast + 2 * previous_beats + 32) current.queued = 1'b1;
      if (current.first_cycle - current.due_cycle > worst_start)
        worst_start = current.first_cycle - current.due_cycle;
    end
    beats_sent++;
    tvalid = 1'b0;
    if (line_rate) credit -= 1000 * $countones(tkeep) + (tlast ? 24_000 : 0);
    if (!tlast) begin
      beat_index++;
      return;
    end
    current.last_cycle = longint'(cycle);
    previous_tlast = current.last_cycle;
    previous_beats = current.beats();
    frames_sent++;
    if (trace) begin
      hfh_log::info($sformatf("dl frame %0d: %0d messages, %0d bytes, due %0d, cycles %0d to %0d", current.id,
                              current.messages.size(), current.bytes.size(), current.due_cycle, current.first_cycle,
                              current.last_cycle));
    end
    model.frame_done(current);
    if (capture != null) capture.frame_done(current);
    current = null;
  endfunction

  // rst_n cuts the frame in flight, which then never reaches the model
  virtual function void reset();
    current = null;
    tvalid = 1'b0;
  endfunction

  virtual function void report();
    hfh_log::info($sformatf("%s: %0d frames, %0d beats, %0d waiting, %0d cycles stalled, frames up to %0d cycles behind",
                            name, frames_sent, beats_sent, pending.size(), stall_cycles, worst_start));
    if (current != null)
      hfh_log::info($sformatf("%s: frame %0d stuck at beat %0d of %0d since cycle %0d", name,
                              current.id, beat_index, current.beats(), current.first_cycle));
  endfunction
endclass
