// Payload sizes outside the data range in the middle of a chain
class dl_payload_size_test extends dl_base_test;
  bit wrapped;  // sizes of 16,384 and more, else sizes below 8
  int frames_made;
  int spacing;  // BFs between injected frames
  int first_size;  // sizes below 8 go round from here, then at random
  int overruns;
  dl_message good[$];  // must be accepted and played
  bit injected[int];  // by message ID

  function new(hfh_env env, string name);
    super.new(env, name);
    wrapped = name == "dl_payload_size_wrap";
    frames_made = wrapped ? 30 : 48;
    spacing = wrapped ? 8 : 3;
    bfs = frames_made * spacing + 60;
  endfunction

  virtual task body();
    set_eth(1'b0, wrapped ? 9000 : 1500);

    // Revision 0 puts a zero flow ID in the byte after a message of payload
    // size 0, so that message is flow 0 whether its missing header bytes are
    // read from the next message or taken as zeros.
    if (!wrapped) env.cfg.eth.revision = 4'd0;
    first_size = int'(env.rng.range(0, 7));
    set_port(0, 3);
    set_flow(0, 0, 10, 4, 0);
    set_flow(1, 0, 10, 4, 0);
    add_entry(0, 0);
    add_entry(0, 1);
    start();

    // Flow 1 carries the ordinary traffic, flow 0 the injected frames
    traffic.flows = '{1};
    standard_traffic(bfs);
    for (int i = 0; i < frames_made; i++) begin
      if (wrapped) wrapped_frame(i);
      else short_frame(i);
      run_bfs(spacing);
    end
    finish_traffic();
  endtask

  function dl_message good_message(longint abs_bf);
    dl_message message = dl.model.new_message(0, abs_bf, traffic.next_seq[0]);
    traffic.next_seq[0] = (traffic.next_seq[0] + 1) & 'hffff;
    good.push_back(message);
    injected[message.id] = 1'b1;
    return message;
  endfunction

  // SIZES BELOW 8
  // A message of 4 + size bytes with C = 1 ahead of a good message of flow 0.
  // Every sixth frame instead ends on such a message with C = 0, whose 12
  // header bytes run past the frame end.
  task automatic short_frame(int index);
    longint a = port_bf(0) + 20;
    int size = (index < 16) ? (first_size + index) % 8 : int'(env.rng.range(0, 7));
    int choice = int'(env.rng.range(0, 2));
    int flow = (choice == 2) ? int'(env.rng.range(2, NUM_FLOWS - 1)) : choice;
    dl_frame frame = dl.model.new_frame();
    dl_message short_message;

    if (size == 0) flow = 0;
    short_message = dl.model.new_message(flow, a + 2, 0);
    injected[short_message.id] = 1'b1;
    short_message.payload_size = size;
    short_message.short_wire = 1'b1;
    if (env.rng.chance(12)) short_message.revision = 1;

    if (index % 6 == 5) begin
      frame.add(good_message(a));
      frame.add(good_message(a + 1));
      frame.add(short_message);
      frame.overrun_index = 2;
      frame.overrun_field = size;
      overruns++;
    end else begin
      if (env.rng.chance(50)) frame.add(good_message(a + 1));
      frame.add(short_message);
      frame.add(good_message(a));
    end
    frame.due_cycle = longint'(env.cycle) + 2;
    hfh_log::info($sformatf("frame %0d: payload size %0d to flow %0d, revision %0d, %0d messages",
                            frame.id, size, flow, short_message.revision, frame.messages.size()));
    dl.driver.push(frame);
  endtask

  // SIZES OF 16,384 AND MORE
  // Good messages, then one whose payload size is 16,384·j + s where 4 + s
  // ends inside the frame, then up to two messages dropped with the chain.
  // The frame is 1,200 to 4,000 bytes long.
  task automatic wrapped_frame(int index);
    longint a = port_bf(0) + 20;
    int total = (index == 0) ? 2712 : int'(env.rng.range(1200, 4000));
    int lead = int'(env.rng.range(1, 3));
    int trail = int'(env.rng.range(0, 2));
    int multiple = int'(env.rng.range(1, 3));
    int field = total - 14;
    int offset;
    int room;
    int size;
    dl_frame frame = dl.model.new_frame();
    dl_message overrun;

    for (int m = 0; m < lead; m++) frame.add(good_message(a + m));
    overrun = dl.model.new_message(int'(env.rng.range(0, 1)), a + 5, 0);
    injected[overrun.id] = 1'b1;
    overrun.data = new[env.rng.range(0, field - 24 * (lead + trail) - 16)];
    foreach (overrun.data[i]) overrun.data[i] = env.rng.byte_value();
    frame.add(overrun);
    for (int m = 0; m < trail; m++) begin
      dl_message message = dl.model.new_message(0, a + 3 + m, 0);
      injected[message.id] = 1'b1;
      frame.add(message);
    end
    frame.overrun_index = lead;

    // Pad to the chosen length, then pick s
    frame.build();
    frame.extra_pad = field - frame.data_field;
    offset = frame.messages[lead].offset;
    room = field - offset - 4;
    size = (index == 0 && room >= 1474) ? 1474 : int'(env.rng.range(0, room));
    if (index == 0 && room >= 1474) multiple = 2;
    frame.overrun_field = 16384 * multiple + size;
    overruns++;
    frame.due_cycle = longint'(env.cycle) + 2;
    hfh_log::info($sformatf("frame %0d: %0d bytes, payload size %0d at data byte %0d, %0d messages",
                            frame.id, total, frame.overrun_field, offset, frame.messages.size()));
    dl.driver.push(frame);
  endtask

  virtual task final_checks();
    bit [31:0] value;
    super.final_checks();
    foreach (good[i]) begin
      if (good[i].mask != (dl_mask_t'(1) << DL_ACCEPTED)) begin
        dl.model.error($sformatf("%s behind the malformed message not accepted: %s",
                                 good[i].describe(), dl_outcome_names(good[i].mask)));
        break;
      end
    end
    foreach (dl.model.messages[i]) begin
      dl_message message = dl.model.messages[i];
      if (injected.exists(message.id)) continue;
      if (message.mask != (dl_mask_t'(1) << DL_ACCEPTED)) begin
        dl.model.error($sformatf("traffic %s not accepted: %s", message.describe(),
                                 dl_outcome_names(message.mask)));
        break;
      end
    end
    env.regs.read_global_counter(HFH_GCNT_RX_CHAIN_OVERRUN, value);
    if (value != overruns)
      dl.model.error($sformatf("RX_CHAIN_OVERRUN counter %0d, %0d frames overrun", value,
                               overruns));
  endtask
endclass
