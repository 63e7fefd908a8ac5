// One numbering of a port, in force from the cycle it takes effect
class dl_pcs_numbering;
  longint effective;
  longint lock_cycle;
  longint lock_bf;
  longint offset;
  bit first_lock;

  function longint bf_at(longint cycle);
    return lock_bf + dl_floor_div(cycle - lock_cycle - offset, DL_BF_CYCLES);
  endfunction

  function longint start_of(longint abs_bf);
    return lock_cycle + (abs_bf - lock_bf) * DL_BF_CYCLES + offset;
  endfunction

  // First BF that starts once the numbering is in force
  function longint first_bf();
    return bf_at(effective - 1) + 1;
  endfunction
endclass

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
  longint first_start = -1;  // first BF start since rst_n

  // Numberings of the port, followed from the pulses and the TX_OFFSET writes
  // on the bus. The sequence check walks them from the last BF checked, and
  // a test clears previous_bf where it cannot follow the port.
  dl_pcs_numbering numberings[$];
  longint offset_value;  // TX_OFFSET as written
  bit seen_locked;
  longint seen_lock_cycle;
  bit access_before;  // APB access phase in the previous cycle
  longint previous_bf = -1;
  int previous_index;
  bit expect_first;  // no BF has started since the first lock
  bit bf_first;  // the BF being collected is the first after the lock
  int withheld;  // first starts of a new numbering withheld

  localparam longint RENUMBER_CYCLES = 33;

  function new(virtual hfh_top_if vif, int port, dl_model model);
    super.new($sformatf("dl_pcs_tx%0d", port));
    this.vif = vif;
    this.port = port;
    this.model = model;
    this.setup = model.ports[port];
  endfunction

  virtual function void report();
    if (bf_seen > 0)
      hfh_log::info($sformatf("%s: %0d BFs, %0d checked, %0d numberings, %0d first starts withheld",
                              name, bf_seen, bf_checked, numberings.size(), withheld));
  endfunction

  virtual function void reset();
    active = 1'b0;
    previous_bf = -1;
    first_start = -1;
    numberings.delete();
    offset_value = 0;
    seen_locked = 1'b0;
    access_before = 1'b0;
    expect_first = 1'b0;
    bf_first = 1'b0;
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
    follow_numbering(now);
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
      bf_first = expect_first;
      expect_first = 1'b0;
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

  // NUMBERING
  // A pulse that locks or moves local time shows in the time base in its own
  // cycle. A write takes effect at the end of its first access cycle, and
  // only a legal value that differs from the present one renumbers. A
  // PORT_CTRL write can stop or start the port, so the sequence restarts.
  function void follow_numbering(longint now);
    bit access = vif.apb_hfh_psel === 1'b1 && vif.apb_hfh_penable === 1'b1;
    if (model.time_base.locked &&
        (!seen_locked || model.time_base.lock_cycle != seen_lock_cycle)) begin
      add_numbering(model.time_base.lock_cycle, !seen_locked);
    end
    seen_locked = model.time_base.locked;
    seen_lock_cycle = model.time_base.lock_cycle;

    if (access && !access_before && vif.apb_hfh_pwrite === 1'b1) begin
      if (vif.apb_hfh_paddr == APB_ADDR_W'(HFH_TX_OFFSET(port))) begin
        longint value = longint'(vif.apb_hfh_pwdata & HFH_TX_OFFSET_VALUE_MASK);
        if (value <= longint'(HFH_TX_OFFSET_MAX) && value != offset_value) begin
          offset_value = value;
          if (seen_locked) add_numbering(now, 1'b0);
        end
      end else if (vif.apb_hfh_paddr == APB_ADDR_W'(HFH_PORT_CTRL(port))) begin
        previous_bf = -1;
        expect_first = 1'b0;
      end
    end
    access_before = access;
  endfunction

  function void add_numbering(longint event_cycle, bit first_lock);
    dl_pcs_numbering numbering = new();
    numbering.effective = event_cycle + RENUMBER_CYCLES;
    numbering.lock_cycle = model.time_base.lock_cycle;
    numbering.lock_bf = model.time_base.lock_bf;
    numbering.offset = offset_value;
    numbering.first_lock = first_lock;
    numberings.push_back(numbering);
    if (first_lock) expect_first = 1'b1;
  endfunction

  // Latest numbering in force at the cycle, -1 before the first lock
  function int numbering_at(longint cycle);
    for (int i = numberings.size() - 1; i >= 0; i--)
      if (numberings[i].effective <= cycle) return i;
    return -1;
  endfunction

  function string bf_name(longint abs_bf);
    return $sformatf("%0d/%0d/%0d", dl_abs_rfn(abs_bf), dl_abs_z(abs_bf), dl_abs_x(abs_bf));
  endfunction

  // The BFs sent after the previous one, up to the one that starts at cycle.
  // The old numbering runs on up to the cycle before the new one takes
  // effect, and its BF under way then is sent whole. The new numbering goes
  // on from its first BF, or from the one after when that first start falls
  // inside the beats of the old numbering's last BF.
  function void check_sequence(longint cycle);
    int index = previous_index;
    longint expected_bf = previous_bf + 1;
    longint expected_start = numberings[index].start_of(expected_bf);
    longint missing_bf;
    longint missing_start;
    int missing = 0;
    forever begin
      while (index + 1 < numberings.size() && expected_start >= numberings[index+1].effective) begin
        dl_pcs_numbering old = numberings[index];
        dl_pcs_numbering next = numberings[index+1];
        longint last_start = old.start_of(old.bf_at(next.effective - 1));
        index++;
        expected_bf = next.first_bf();
        expected_start = next.start_of(expected_bf);
        if (!next.first_lock && expected_start < last_start + setup.mult()) begin
          expected_bf++;
          expected_start += DL_BF_CYCLES;
          if (cycle >= expected_start) withheld++;
        end
      end
      if (expected_start >= cycle || missing > 1000) break;
      if (missing == 0) begin
        missing_bf = expected_bf;
        missing_start = expected_start;
      end
      missing++;
      expected_bf++;
      expected_start += DL_BF_CYCLES;
    end
    if (missing > 0)
      error($sformatf("%0d BFs missing, the first %s due in cycle %0d", missing,
                      bf_name(missing_bf), missing_start));
    if (expected_start > cycle)
      error($sformatf("BF sent where none starts, the next due is %s in cycle %0d",
                      bf_name(expected_bf), expected_start));
  endfunction

  // Number and start cycle of the BF from the numbering in force. Returns 0
  // when the BF is not where a numbering puts it.
  function bit check_numbering(output longint abs_bf);
    int index = numbering_at(start_cycle);
    dl_pcs_numbering numbering;
    longint expected_start;
    if (index < 0) begin
      error(numberings.size() == 0 ? "BF sent before local time locked" :
                                     "BF sent within 33 cycles of the first lock");
      previous_bf = -1;
      return 1'b0;
    end
    numbering = numberings[index];

    // The first lock sends no BF that starts within 33 cycles of the pulse
    if (bf_first && numbering.first_lock && previous_bf < 0) begin
      longint first = numbering.first_bf();
      if (numbering.start_of(first) != start_cycle)
        error($sformatf("first BF after the lock, expected %s in cycle %0d", bf_name(first),
                        numbering.start_of(first)));
    end
    if (previous_bf >= 0) check_sequence(start_cycle);

    abs_bf = numbering.bf_at(start_cycle);
    expected_start = numbering.start_of(abs_bf);
    previous_bf = -1;
    if (expected_start != start_cycle) begin
      error($sformatf("BF starts %0d cycles into the port's BF %s", start_cycle - expected_start,
                      bf_name(abs_bf)));
      return 1'b0;
    end
    if (z != dl_abs_z(abs_bf) || x != dl_abs_x(abs_bf)) begin
      error($sformatf("expected BF %0d/%0d", dl_abs_z(abs_bf), dl_abs_x(abs_bf)));
      return 1'b0;
    end
    previous_bf = abs_bf;
    previous_index = index;
    return 1'b1;
  endfunction

  function void bf_done();
    longint abs_bf;
    int rfn;
    bit covered[];
    dl_table_entry entries[$];
    bf_seen++;
    if (!checking(start_cycle)) begin
      previous_bf = -1;
      return;
    end
    bf_checked++;
    if (!check_numbering(abs_bf)) return;
    if (model.in_blackout(port, start_cycle)) return;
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
