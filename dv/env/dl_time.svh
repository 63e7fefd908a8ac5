class dl_time;
  bit locked;
  longint lock_cycle;
  longint lock_bf;  // absolute local BF at lock_cycle
  longint tx_offset[4];
  int resyncs;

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
    locked = 1'b1;
    lock_cycle = now;

    // Keep the new frame number near the old one
    lock_bf = dl_abs_bf(rfn, 0, 0);
    while (lock_bf < expected_bf - 2048 * DL_BF_PER_RF) lock_bf += 4096 * DL_BF_PER_RF;
    while (lock_bf > expected_bf + 2048 * DL_BF_PER_RF) lock_bf -= 4096 * DL_BF_PER_RF;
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
endclass
