class dl_traffic;
  dl_model model;
  dl_mac_driver driver;
  hfh_rng rng;
  int flows[$];
  int next_seq[NUM_FLOWS];

  // Tlast to the begin of the message's first BF, in cycles
  longint lead_min = 6 * DL_BF_CYCLES;
  longint lead_max = 40 * DL_BF_CYCLES;
  int duplicate_percent;
  int bad_percent;
  bit resend_bad = 1'b1;
  int pack_messages = 8;  // messages per frame at most
  longint pack_window = DL_BF_CYCLES;  // due times within a frame
  int overrun_percent;  // a payload size in the middle of a chain runs past the end
  bit pool_maybe;  // messages may find the pool empty
  longint burst_due = -1;  // every frame due at this cycle, in target order
  int max_field;
  int messages_made;

  // Groups left to the test, by the model's group key
  bit reserved[longint];

  // Spans of due cycles kept free of frames. A message of the span's port is
  // not sent, and one of another port (every port for -1) goes before it.
  longint quiet_from[$];
  longint quiet_to[$];
  int quiet_port[$];
  longint quiet_lead = 400;  // cycles before the span

  function new(dl_model model, dl_mac_driver driver, int unsigned seed);
    this.model = model;
    this.driver = driver;
    rng = new(seed, 302);
  endfunction

  function void use_enabled_flows();
    flows.delete();
    foreach (model.flows[f]) if (model.flows[f].enable && model.in_table(f)) flows.push_back(f);
  endfunction

  function longint random_lead();
    return longint'(rng.range(int'(lead_min), int'(lead_max)));
  endfunction

  // One message for every group of the flows whose playout begins in
  // [from_cycle, to_cycle), sent lead cycles before that begin.
  function void make(longint from_cycle, longint to_cycle);
    dl_message made[$];
    foreach (flows[i]) begin
      int f = flows[i];
      dl_flow_setup setup = model.flows[f];
      longint a = model.time_base.port_bf_at(setup.port, from_cycle) + 2;
      a = a - (a % setup.n()) + setup.n();
      for (; model.begin_cycle(setup.port, a) < to_cycle; a += setup.n()) begin
        dl_message message;
        longint lead = random_lead();
        if (reserved.exists(model.group_key(f, a))) continue;
        if (!clear_of_quiet(setup.port, model.begin_cycle(setup.port, a), lead)) continue;
        message = model.new_message(f, a, next_seq[f]);
        next_seq[f] = (next_seq[f] + 1) & 'hffff;
        message.lead_cycles = lead;
        message.pool_maybe = pool_maybe;
        made.push_back(message);
        if (duplicate_percent > 0 && rng.chance(duplicate_percent)) begin
          dl_message twin = message.copy(model.next_message_id++, model.rng, setup, 1'b0);
          twin.lead_cycles = message.lead_cycles / 2;
          twin.pool_maybe = pool_maybe;
          made.push_back(twin);
        end
      end
    end
    if (burst_due >= 0) made.sort() with (model.begin_cycle(item.port, item.abs_bf));
    else made.sort() with (model.begin_cycle(item.port, item.abs_bf) - item.lead_cycles);
    pack(made);
  endfunction

  function void add_quiet(longint from_cycle, longint to_cycle, int port);
    quiet_from.push_back(from_cycle);
    quiet_to.push_back(to_cycle);
    quiet_port.push_back(port);
  endfunction

  // False when the message is not to be sent, else the lead moved past
  // every quiet span it falls in
  function bit clear_of_quiet(int port, longint begin_at, ref longint lead);
    foreach (quiet_from[i]) begin
      longint due = begin_at - lead;
      if (due < quiet_from[i] - quiet_lead / 2 || due >= quiet_to[i]) continue;
      if (quiet_port[i] == port) return 1'b0;
      if (quiet_port[i] < 0) lead = begin_at - (quiet_from[i] - quiet_lead);
    end
    return 1'b1;
  endfunction

  function longint due_of(dl_message message);
    return model.begin_cycle(message.port, message.abs_bf) - message.lead_cycles;
  endfunction

  // Consecutive messages with close due times share a frame
  function void pack(dl_message made[$]);
    dl_frame frame;
    int bytes;
    int limit = (max_field > 0) ? max_field : model.max_data_field;
    foreach (made[i]) begin
      dl_message message = made[i];
      int size = ((message.wire_bytes() + 3) / 4) * 4;
      if (frame != null && (frame.messages.size() >= pack_messages || bytes + size > limit ||
                            (burst_due < 0 && due_of(message) - frame.due_cycle > pack_window))) begin
        send(frame);
        frame = null;
      end
      if (frame == null) begin
        frame = model.new_frame();
        frame.due_cycle = due_of(message);
        bytes = 0;
      end
      frame.add(message);
      bytes += size;
      messages_made++;
    end
    if (frame != null) send(frame);
  endfunction

  // The frame's due cycle is that of its first beat, so the transfer time
  // comes off it.
  function void send(dl_frame frame);
    int bytes = 18;
    foreach (frame.messages[i]) bytes += ((frame.messages[i].wire_bytes() + 3) / 4) * 4;
    frame.due_cycle -= longint'(bytes / AXIS_BYTES + 1);
    if (burst_due >= 0) frame.due_cycle = burst_due;
    if (overrun_percent > 0 && frame.messages.size() >= 3 && rng.chance(overrun_percent)) begin
      frame.overrun_index = int'(rng.range(1, frame.messages.size() - 2));
      frame.overrun_bytes = int'(rng.range(1, 40));
    end
    if (bad_percent > 0 && rng.chance(bad_percent)) begin
      frame.bad = 1'b1;
      if (resend_bad) begin
        dl_frame again = model.new_frame();
        foreach (frame.messages[i]) begin
          dl_message message = frame.messages[i];
          again.add(message.copy(model.next_message_id++, model.rng, model.flows[message.flow], 1'b1));
        end
        again.due_cycle = frame.due_cycle + 40;
        driver.push(again);
      end
    end
    driver.push(frame);
  endfunction
endclass
