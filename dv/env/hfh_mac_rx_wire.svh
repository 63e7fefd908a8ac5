// A frame as it arrives from the line, and the control-word frame it carries
// when the control-word model is to judge it
class hfh_wire_frame;
  byte unsigned    bytes[$];
  longint          due_cycle;  // it enters the line no earlier
  longint          wire_start;  // thousandths of a byte of line time
  hfh_cw_dl_frame  cw;
  int              accepted;  // bytes taken by the block
  longint          first_cycle = -1;  // first beat taken

  function int beats();
    return (bytes.size() + AXIS_BYTES - 1) / AXIS_BYTES;
  endfunction
endclass

// MAC receive side at 50 Gb/s. Frames arrive from the line at 18.708 bytes
// per cycle with 24 bytes of preamble, FCS and gap each, whether or not the
// block takes them. A beat is offered once its bytes have arrived. The
// backlog is the bytes of whole arrived beats that the block has not yet
// taken because hfh_mac_rx_tready was low.
class hfh_mac_rx_wire extends hfh_component;
  virtual hfh_top_if vif;
  hfh_cw_dl_model    cw_model;
  hfh_wire_frame     pending[$];  // due order
  hfh_wire_frame     on_wire[$];  // entered the line, not yet taken whole
  int                credit_per_cycle = 18_708;
  int                overhead = 24_000;
  longint            wire_position;  // thousandths of a byte since the start
  longint            wire_end;
  longint            backlog;
  int                arrived_count;  // frames at the head of on_wire that have arrived whole
  longint            arrived_waiting;  // their bytes not yet taken
  longint            backlog_max;
  longint            backlog_max_cycle;
  int                curve_cycles = 1000;
  longint            curve[$];  // largest backlog of each curve_cycles interval
  longint            wire_busy_cycles;
  int                frames_taken;
  longint            first_taken = -1;
  longint            last_taken;
  longint            bytes_taken;
  bit                tvalid;
  bit                tlast;
  bit [AXIS_W-1:0]   tdata;
  bit [AXIS_KEEP_W-1:0] tkeep;

  function new(virtual hfh_top_if vif);
    super.new("mac_rx_wire");
    this.vif = vif;
  endfunction

  function void push(hfh_wire_frame frame);
    int i;
    i = pending.size();
    while (i > 0 && pending[i-1].due_cycle > frame.due_cycle) i--;
    pending.insert(i, frame);
  endfunction

  function bit idle();
    return pending.size() == 0 && on_wire.size() == 0;
  endfunction

  local function int arrived(hfh_wire_frame frame);
    longint bytes;
    if (wire_position <= frame.wire_start) return 0;
    bytes = (wire_position - frame.wire_start) / 1000;
    return bytes > frame.bytes.size() ? frame.bytes.size() : int'(bytes);
  endfunction

  // Bytes of the frame's whole beats on hand
  local function int whole_beats(hfh_wire_frame frame);
    int bytes;
    bytes = arrived(frame);
    if (bytes == frame.bytes.size()) return bytes;
    return (bytes / AXIS_BYTES) * AXIS_BYTES;
  endfunction

  virtual function void drive(longint unsigned cycle);
    hfh_wire_frame head;

    // LINE
    wire_position += credit_per_cycle;
    while (pending.size() != 0 && pending[0].due_cycle <= longint'(cycle)) begin
      hfh_wire_frame frame;
      frame = pending.pop_front();
      frame.wire_start = wire_end > wire_position ? wire_end : wire_position;
      wire_end = frame.wire_start + 1000 * longint'(frame.bytes.size()) + overhead;
      on_wire.push_back(frame);
    end
    if (wire_end > wire_position) wire_busy_cycles++;

    // STREAM
    if (!tvalid && on_wire.size() != 0) begin
      int beat;
      head = on_wire[0];
      beat = head.accepted / AXIS_BYTES;
      if (whole_beats(head) >= head.accepted + AXIS_BYTES ||
          whole_beats(head) == head.bytes.size()) begin
        tdata = '0;
        tkeep = '0;
        for (int i = 0; i < AXIS_BYTES; i++)
          if (AXIS_BYTES * beat + i < head.bytes.size()) begin
            tdata[8*i+:8] = head.bytes[AXIS_BYTES*beat+i];
            tkeep[i] = 1'b1;
          end
        tlast = beat == head.beats() - 1;
        tvalid = 1'b1;
      end
    end
    vif.mac_hfh_rx_tvalid = tvalid;
    vif.mac_hfh_rx_tdata = tvalid ? tdata : '0;
    vif.mac_hfh_rx_tkeep = tvalid ? tkeep : '0;
    vif.mac_hfh_rx_tlast = tvalid && tlast;
    vif.mac_hfh_rx_tuser = 1'b0;
  endfunction

  virtual function void sample(longint unsigned cycle);
    if (tvalid && vif.hfh_mac_rx_tready === 1'b1 && vif.rst_n === 1'b1) begin
      hfh_wire_frame head;
      head = on_wire[0];
      if (head.accepted == 0) head.first_cycle = longint'(cycle);
      if (head.cw != null) begin
        if (head.accepted == 0) head.cw.first_cycle = longint'(cycle);
        head.cw.beat_cycles.push_back(longint'(cycle));
      end
      head.accepted += $countones(tkeep);
      bytes_taken += $countones(tkeep);
      if (arrived_count > 0) arrived_waiting -= $countones(tkeep);
      tvalid = 1'b0;
      if (first_taken < 0) first_taken = longint'(cycle);
      last_taken = longint'(cycle);
      if (tlast) begin
        frames_taken++;
        void'(on_wire.pop_front());
        if (arrived_count > 0) arrived_count--;
        if (head.cw != null) begin
          head.cw.last_cycle = longint'(cycle);
          if (cw_model != null) cw_model.frame_done(head.cw);
        end
        frame_taken(head, longint'(cycle));
      end
    end

    // BACKLOG
    // Whole frames are summed as they arrive, so a long queue costs nothing per cycle
    while (arrived_count < on_wire.size() &&
           arrived(on_wire[arrived_count]) == on_wire[arrived_count].bytes.size()) begin
      arrived_waiting += on_wire[arrived_count].bytes.size() - on_wire[arrived_count].accepted;
      arrived_count++;
    end
    backlog = arrived_waiting;
    for (int i = arrived_count; i < on_wire.size(); i++) begin
      if (arrived(on_wire[i]) == 0) break;
      backlog += whole_beats(on_wire[i]) - on_wire[i].accepted;
    end
    if (backlog > backlog_max) begin
      backlog_max = backlog;
      backlog_max_cycle = longint'(cycle);
    end
    while (curve.size() <= int'(cycle / longint'(curve_cycles))) curve.push_back(0);
    if (backlog > curve[curve.size()-1]) curve[curve.size()-1] = backlog;
  endfunction

  // Called once the frame's last beat is taken
  virtual function void frame_taken(hfh_wire_frame frame, longint last_cycle);
  endfunction

  // Largest backlog of the curve intervals that overlap [from_cycle, to_cycle)
  function longint backlog_between(longint from_cycle, longint to_cycle);
    longint largest;
    largest = 0;
    foreach (curve[i])
      if (longint'(i + 1) * curve_cycles > from_cycle && longint'(i) * curve_cycles < to_cycle &&
          curve[i] > largest)
        largest = curve[i];
    return largest;
  endfunction

  // Cycle in which the last byte of the frames on the line arrives
  function longint wire_end_cycle();
    return (wire_end - overhead + credit_per_cycle - 1) / credit_per_cycle;
  endfunction

  virtual function void reset();
    tvalid = 1'b0;
    on_wire.delete();
    arrived_count = 0;
    arrived_waiting = 0;
  endfunction

  virtual function void report();
    hfh_log::info($sformatf("%s: %0d frames, %0d bytes taken in cycles %0d to %0d, line busy %0d cycles, backlog up to %0d bytes in cycle %0d",
                            name, frames_taken, bytes_taken, first_taken, last_taken,
                            wire_busy_cycles, backlog_max, backlog_max_cycle));
  endfunction
endclass
