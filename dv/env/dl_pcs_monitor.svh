class dl_pcs_monitor extends hfh_component;
  virtual hfh_top_if vif;
  int port;
  dl_model model;
  dl_port_setup setup;

  // BF being collected
  bit active;
  longint start_cycle;
  longint last_beat_cycle;
  int beats;
  int z;
  int x;
  byte unsigned bytes[];

  // Checks apply to BFs starting in a window, IQ only outside blackouts
  longint check_from = -1;
  longint check_until = -1;
  longint bf_seen;
  longint bf_checked;
  longint previous_bf = -1;
  int previous_view = -1;
  longint first_start = -1;  // first BF start since rst_n
  int jump_tolerance = 3;

  function new(virtual hfh_top_if vif, int port, dl_model model);
    super.new($sformatf("dl_pcs_tx%0d", port));
    this.vif = vif;
    this.port = port;
    this.model = model;
    this.setup = model.ports[port];
  endfunction

  virtual function void report();
    if (bf_seen > 0) hfh_log::info($sformatf("%s: %0d BFs, %0d checked", name, bf_seen, bf_checked));
  endfunction

  virtual function void reset();
    active = 1'b0;
    previous_bf = -1;
    first_start = -1;
  endfunction

  function void error(string text);
    model.error($sformatf("port %0d BF %0d/%0d at cycle %0d: %s", port, z, x, start_cycle, text));
  endfunction

  virtual function void sample(longint unsigned cycle);
    longint now = longint'(cycle);
    int m = setup.mult();
    bit [BEAT_W-1:0] data;
    int beat_z;
    int beat_x;
    if (vif.rst_n !== 1'b1) return;
    if ($isunknown(vif.hfh_pcs_tx_valid[port])) begin
      if (checking(now)) error("tx_valid unknown");
      return;
    end
    if (!vif.hfh_pcs_tx_valid[port]) return;
    if (m == 0) begin
      error("beat on a port without an option");
      return;
    end
    data = vif.hfh_pcs_tx_data[port];
    beat_z = int'(vif.hfh_pcs_tx_z[port]);
    beat_x = int'(vif.hfh_pcs_tx_x[port]);
    if ($isunknown({data, vif.hfh_pcs_tx_bf_start[port], vif.hfh_pcs_tx_z[port],
                    vif.hfh_pcs_tx_x[port]}) && checking(now)) begin
      error("transmit beat has unknown bits");
    end
    if (vif.hfh_pcs_tx_bf_start[port]) begin
      if (first_start < 0) first_start = now;
      if (active && checking(now)) error($sformatf("BF ended after %0d of %0d beats", beats, m));
      active = 1'b1;
      start_cycle = now;
      beats = 0;
      z = beat_z;
      x = beat_x;
      bytes = new[16 * m];
    end else if (!active) begin
      if (checking(now)) model.error($sformatf("port %0d: beat outside a BF at cycle %0d", port, now));
      return;
    end else if (now != last_beat_cycle + 1 && checking(now)) begin
      error("beats not in consecutive cycles");
    end
    if ((beat_z != z || beat_x != x) && checking(now)) error("Z or X changed within the BF");
    if (beats < m) for (int i = 0; i < 16; i++) bytes[16*beats+i] = data[8*i+:8];
    beats++;
    last_beat_cycle = now;
    if (beats == m) begin
      active = 1'b0;
      bf_done();
    end
  endfunction

  // The port must still be sending at the end of a run
  function void check_alive(longint now);
    if (!checking(now)) return;
    if (bf_checked == 0) model.error($sformatf("port %0d sent no BF", port));
    else if (now - start_cycle > 2 * DL_BF_CYCLES)
      model.error($sformatf("port %0d stopped sending at cycle %0d", port, start_cycle));
  endfunction

  function bit checking(longint cycle);
    return check_from >= 0 && cycle >= check_from && (check_until < 0 || cycle <= check_until);
  endfunction

  function void bf_done();
    longint abs_bf;
    int view;
    int rfn;
    bit covered[];
    int m = setup.mult();
    dl_table_entry entries[$];
    bf_seen++;
    if (!checking(start_cycle)) return;
    if (model.in_blackout(port, start_cycle)) begin
      previous_bf = -1;
      return;
    end
    bf_checked++;

    // Timing against local time and the port offset. Across a jump the
    // numbering in effect at the BF start applies, give or take the
    // jump_tolerance cycles in which the test cannot place the jump exactly.
    view = model.time_base.view_at(start_cycle);
    abs_bf = model.time_base.view_bf_at(view, port, start_cycle);
    if (model.time_base.view_start(view, port, abs_bf) != start_cycle) begin
      for (int v = view - 1; v <= view + 1; v++) begin
        longint other_bf;
        if (v == view || v < 0 || v >= model.time_base.history.size()) continue;
        if (start_cycle - model.time_base.history[v > view ? v : view].from_cycle > jump_tolerance ||
            model.time_base.history[v > view ? v : view].from_cycle - start_cycle > jump_tolerance)
          continue;
        other_bf = model.time_base.view_bf_at(v, port, start_cycle);
        if (model.time_base.view_start(v, port, other_bf) == start_cycle) begin
          view = v;
          abs_bf = other_bf;
        end
      end
    end
    if (model.time_base.view_start(view, port, abs_bf) != start_cycle) begin
      error($sformatf("BF starts %0d cycles into the port's BF %0d/%0d", start_cycle -
                      model.time_base.view_start(view, port, abs_bf), dl_abs_z(abs_bf),
                      dl_abs_x(abs_bf)));
      return;
    end
    if (view != previous_view) previous_bf = -1;
    previous_view = view;
    if (z != dl_abs_z(abs_bf) || x != dl_abs_x(abs_bf)) begin
      error($sformatf("expected BF %0d/%0d", dl_abs_z(abs_bf), dl_abs_x(abs_bf)));
      return;
    end
    if (previous_bf >= 0 && abs_bf != previous_bf + 1) begin
      error($sformatf("%0d BFs missing", abs_bf - previous_bf - 1));
    end
    previous_bf = abs_bf;
    rfn = dl_abs_rfn(abs_bf);

    check_control_word(rfn);

    // Containers of the port's table
    covered = new[setup.iq_bits()];
    model.entries_at(port, abs_bf, entries);
    foreach (entries[i]) begin
      int flow = entries[i].flow;
      int offset = entries[i].offset;
      bit bits[];
      bits = new[model.flows[flow].container_bits()];
      foreach (bits[j]) begin
        bits[j] = iq_bit(offset + j);
        covered[offset+j] = 1'b1;
      end
      if (model.in_zero_window(port, start_cycle)) begin
        foreach (bits[j]) if (bits[j]) begin
          error("IQ not zero during a downlink reset");
          break;
        end
      end else if (!(model.zero_allowed(port, start_cycle) && bits_zero(bits))) begin
        model.observe(flow, abs_bf, bits);
      end
    end
    foreach (covered[i]) begin
      if (!covered[i] && iq_bit(i)) begin
        error($sformatf("IQ bit %0d outside every container is set", i));
        break;
      end
    end
  endfunction

  static function bit bits_zero(bit bits[]);
    foreach (bits[i]) if (bits[i]) return 1'b0;
    return 1'b1;
  endfunction

  function bit iq_bit(int index);
    int bit_index = 8 * setup.mult() + index;
    return bytes[bit_index/8][bit_index%8];
  endfunction

  function void check_control_word(int rfn);
    byte unsigned expected = 0;
    if (x == 0) expected = 8'hBC;
    else if (x == 64) expected = byte'(z);
    else if (x == 128) expected = byte'(rfn);
    else if (x == 192) expected = byte'(rfn >> 8) & 8'h0f;
    else if (x % 64 == 2) expected = setup.subchannel2[8*(x/64)+:8];
    if (bytes[0] != expected) begin
      error($sformatf("control byte %02x, expected %02x", bytes[0], expected));
    end
    for (int i = 1; i < setup.mult(); i++) begin
      if (bytes[i] != 0) begin
        error($sformatf("word 0 byte %0d is %02x, expected zero", i, bytes[i]));
        break;
      end
    end
  endfunction
endclass
