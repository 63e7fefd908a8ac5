// Numbering of every port from the cycle it takes effect on the CPRI side
class dl_numbering;
  longint from_cycle;
  longint lock_cycle;
  longint lock_bf;
  longint tx_offset[4];
endclass

class dl_time;
  bit locked;
  longint lock_cycle;
  longint lock_bf;  // absolute local BF at lock_cycle
  longint tx_offset[4];
  int resyncs;
  longint first_lock_cycle;  // pulse that started the numbering
  longint first_lock_bf;
  longint first_tx_offset[4];  // offsets at that pulse
  longint pulse_not_before = -1;  // no first pulse earlier, when the test knows it

  // Earlier numberings, kept only by tests that check BFs across a jump
  bit keep_history;
  dl_numbering history[$];

  // A pulse sampled in cycle now that would move local time
  function bit jumps(longint now, int rfn);
    longint expected_bf;
    if (!locked) return 1'b0;
    expected_bf = local_bf(now);
    return !((now - lock_cycle) % DL_BF_CYCLES == 0 && dl_abs_z(expected_bf) == 0 &&
             dl_abs_x(expected_bf) == 0 && dl_abs_rfn(expected_bf) == rfn);
  endfunction

  function void pulse(longint now, int rfn);
    longint expected_bf;
    if (locked && !jumps(now, rfn)) return;
    expected_bf = locked ? local_bf(now) : dl_abs_bf(rfn, 0, 0);
    if (locked) resyncs++;
    lock_cycle = now;

    // Keep the new frame number near the old one
    lock_bf = dl_abs_bf(rfn, 0, 0);
    while (lock_bf < expected_bf - 2048 * DL_BF_PER_RF) lock_bf += 4096 * DL_BF_PER_RF;
    while (lock_bf > expected_bf + 2048 * DL_BF_PER_RF) lock_bf -= 4096 * DL_BF_PER_RF;
    if (!locked) begin
      first_lock_cycle = now;
      first_lock_bf = lock_bf;
      first_tx_offset = tx_offset;
    end
    locked = 1'b1;
  endfunction

  // FIRST BF START
  // The first start more than 31 cycles after the first pulse, and its BF. A
  // start within 33 cycles of the pulse is withheld, so one 32 to 35 cycles
  // after it may go either way and the first start is one of two.
  function void first_start_span(int port, output longint low, output longint high,
                                 output longint first_bf);
    longint offset = first_tx_offset[port];
    first_bf = first_lock_bf + dl_floor_div(31 - offset, DL_BF_CYCLES) + 1;
    low = first_lock_cycle + (first_bf - first_lock_bf) * DL_BF_CYCLES + offset;
    high = (low - first_lock_cycle <= 35) ? low + DL_BF_CYCLES : low;
  endfunction

  function longint local_bf(longint cycle);
    return lock_bf + dl_floor_div(cycle - lock_cycle, DL_BF_CYCLES);
  endfunction

  // Start cycle of the port's BF abs_bf
  function longint port_start(int port, longint abs_bf);
    return lock_cycle + (abs_bf - lock_bf) * DL_BF_CYCLES + tx_offset[port];
  endfunction

  // The port's BF running in cycle
  function longint port_bf_at(int port, longint cycle);
    return lock_bf + dl_floor_div(cycle - lock_cycle - tx_offset[port], DL_BF_CYCLES);
  endfunction

  // NUMBERING AS SENT
  function dl_numbering snapshot(longint from_cycle);
    dl_numbering view = new();
    view.from_cycle = from_cycle;
    view.lock_cycle = lock_cycle;
    view.lock_bf = lock_bf;
    view.tx_offset = tx_offset;
    return view;
  endfunction

  // Call before and after a change that the ports follow from cycle effective
  function void before_change();
    if (keep_history && history.size() == 0) history.push_back(snapshot(-1));
  endfunction

  function void after_change(longint effective);
    if (keep_history) history.push_back(snapshot(effective));
  endfunction

  // Index of the numbering in effect in cycle, -1 for the present one
  function int view_at(longint cycle);
    for (int i = history.size() - 1; i >= 0; i--) if (history[i].from_cycle <= cycle) return i;
    return -1;
  endfunction

  function longint view_bf_at(int view, int port, longint cycle);
    dl_numbering at;
    if (view < 0) return port_bf_at(port, cycle);
    at = history[view];
    return at.lock_bf + dl_floor_div(cycle - at.lock_cycle - at.tx_offset[port], DL_BF_CYCLES);
  endfunction

  function longint view_start(int view, int port, longint abs_bf);
    dl_numbering at;
    if (view < 0) return port_start(port, abs_bf);
    at = history[view];
    return at.lock_cycle + (abs_bf - at.lock_bf) * DL_BF_CYCLES + at.tx_offset[port];
  endfunction
endclass
