class hfh_timing_model extends hfh_component;
  virtual hfh_top_if vif;
  bit                enabled;
  longint unsigned   next_pulse;  // cycle of the next scheduled pulse
  bit [RFN_W-1:0]    next_rfn;
  bit                demand;  // off-schedule pulse requested
  bit [RFN_W-1:0]    demand_rfn;
  bit                locked;
  longint unsigned   lock_cycle;  // cycle 0 of Z=0, X=0 of radio frame lock_rfn
  bit [RFN_W-1:0]    lock_rfn;
  int unsigned       pulses;
  int unsigned       resyncs;  // pulses the timing unit must count as resynchronizations

  function new(virtual hfh_top_if vif);
    super.new("timing");
    this.vif = vif;
  endfunction

  // First pulse at the given cycle, then one per radio frame
  function void start(longint unsigned cycle, bit [RFN_W-1:0] rfn);
    enabled = 1'b1;
    next_pulse = cycle;
    next_rfn = rfn;
  endfunction

  function void stop();
    enabled = 1'b0;
    demand = 1'b0;
  endfunction

  // Extra pulse at the next drive, which restarts the schedule from it
  function void pulse_now(bit [RFN_W-1:0] rfn);
    demand = 1'b1;
    demand_rfn = rfn;
  endfunction

  virtual function void drive(longint unsigned cycle);
    bit fire;
    bit [RFN_W-1:0] rfn;
    fire = 1'b0;
    if (demand) begin
      fire = 1'b1;
      rfn = demand_rfn;
      demand = 1'b0;
      if (locked && (cycle != next_pulse || rfn != next_rfn)) resyncs++;
    end else if (enabled && cycle == next_pulse) begin
      fire = 1'b1;
      rfn = next_rfn;
    end
    vif.tu_hfh_rf_start = fire;
    vif.tu_hfh_rfn = fire ? rfn : RFN_W'(cycle);
    if (fire) begin
      pulses++;
      locked = 1'b1;
      lock_cycle = cycle;
      lock_rfn = rfn;
      next_pulse = cycle + RF_CYCLES;
      next_rfn = rfn + 1'b1;
    end
  endfunction

  virtual function void reset();
    locked = 1'b0;
  endfunction

  // LOCAL TIME
  function hfh_time_t local_time(longint unsigned cycle);
    hfh_time_t now;
    longint unsigned delta;
    longint unsigned offset;
    delta = cycle - lock_cycle;
    offset = delta % RF_CYCLES;
    now.rfn = RFN_W'(lock_rfn + delta / RF_CYCLES);
    now.z = Z_W'(offset / (BF_CYCLES * 256));
    now.x = X_W'((offset / BF_CYCLES) % 256);
    now.cycle = CYCLE_W'(offset % BF_CYCLES);
    return now;
  endfunction
endclass
