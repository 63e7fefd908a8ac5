// Frame and message errors between good frames
class dl_frame_error_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    set_eth(1'b1, 600);
    set_port(0, 3);
    set_flow(0, 0, 16, 2, 0);
    set_flow(1, 0, 10, 3, 2, 0, 16);
    set_flow(2, 0, 8, 2, 0);  // enabled, not in the table
    add_entry(0, 0);
    add_entry(0, 1);
    start();
    traffic.use_enabled_flows();
    standard_traffic(bfs);

    // One faulty frame per BF from a few BFs ahead
    for (int i = 0; i < 60; i++) begin
      longint a = port_bf(0) + traffic.lead_max / BF_CYCLES + 10 + 3 * i;
      dl_frame frame = dl.model.new_frame();
      dl_message message = dl.model.new_message(0, a + 400, 0);
      frame.add(message);
      case (i % 15)
        0: frame.destination[0] = ~frame.destination[0];
        1: frame.ethertype = 16'h88B5;
        2: frame.vlan = 1'b0;
        3: frame.vlan_tci[11:0] = frame.vlan_tci[11:0] + 1'b1;
        4: begin
          // Data field over the 600-octet maximum
          for (int j = 1; j < 40; j++) frame.add(dl.model.new_message(0, a + 400 + j, j));
        end
        5: message.revision = 2;
        6: message.msg_type = 'h81;
        7: message.flow = 9;  // disabled
        8: message.format_byte = byte'(message.format_byte + 1);
        9: message.sent_n_log2 = 1;
        10: message.payload_size = message.size_field() - 1;
        11: begin
          frame.messages.delete();
          message = dl.model.new_message(1, a + 400 - (a % 4), 0);
          message.x_override = (dl_abs_x(message.abs_bf) + 2) % 256;
          frame.add(message);
        end
        12: message.z_override = 150 + i % 50;
        13: frame.destination = 48'hFF_FF_FF_FF_FF_FF;
        default: begin
          // A good frame for a flow without a container
          frame.messages.delete();
          frame.add(dl.model.new_message(2, a, i));
        end
      endcase
      frame.due_cycle = dl.model.begin_cycle(0, a) - 8 * BF_CYCLES;
      dl.driver.push(frame);
    end
    finish_traffic();
  endtask
endclass

// A payload size overrunning the frame in the middle of a chain
class dl_chain_overrun_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    set_eth();
    set_port(0, 4);
    set_port(1, 2, 1234);
    for (int f = 0; f < 6; f++) set_flow(f, f / 3, 8 + 2 * f, 2, f % 3);
    for (int f = 0; f < 6; f++) add_entry(f / 3, f);
    traffic.pack_messages = 8;
    traffic.pack_window = 6 * BF_CYCLES;
    traffic.overrun_percent = 30;
    start();
    traffic.use_enabled_flows();
    standard_traffic(bfs);
    finish_traffic();
  endtask
endclass

// 65 messages in one frame, the last one dropped
class dl_excess_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    set_eth();
    set_port(0, 3);
    for (int f = 0; f < 4; f++) set_flow(f, 0, 8, 2, 0);  // 16-byte messages
    for (int f = 0; f < 4; f++) add_entry(0, f);
    start();
    for (int round = 0; round < 3; round++) begin
      dl_message messages[$];
      longint a = port_bf(0) + 12 + 20 * round;
      for (int i = 0; i < 65; i++) begin
        int flow = i % 4;
        messages.push_back(dl.model.new_message(flow, a + i / 4, traffic.next_seq[flow]++));
      end
      dl.driver.push(frame_of(messages, dl.model.begin_cycle(0, a) - 6 * BF_CYCLES));
      run_bfs(20);
    end
    finish_traffic();
  endtask
endclass

// 16-byte messages in back-to-back frames of 64, nothing lost
class dl_small_messages_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    longint from_cycle;
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, 5, 29 * p);
    for (int f = 0; f < NUM_FLOWS; f++) set_flow(f, f % 4, 8, 2, 0);
    for (int f = 0; f < NUM_FLOWS; f++) add_entry(f % 4, f);
    traffic.pack_messages = 64;
    start();
    traffic.use_enabled_flows();

    // A burst of 40 BFs of traffic for every flow, sent at once. The parser
    // takes about 50 BFs for it, so the targets start 60 BFs ahead.
    from_cycle = env.cycle + 60 * BF_CYCLES;
    traffic.burst_due = env.cycle + 2;
    traffic.lead_min = 0;
    traffic.lead_max = 0;
    traffic.make(from_cycle, from_cycle + 40 * BF_CYCLES);
    bfs = 110;
    finish_traffic();
  endtask

  virtual task final_checks();
    super.final_checks();
    foreach (dl.model.messages[i]) begin
      if (dl.model.messages[i].mask != (dl_mask_t'(1) << DL_ACCEPTED)) begin
        dl.model.error($sformatf("%s not accepted: %s", dl.model.messages[i].describe(),
                                 dl_outcome_names(dl.model.messages[i].mask)));
        break;
      end
    end
  endtask
endclass

// More pages asked for than the pool holds, then normal traffic again
class dl_pool_exhaustion_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    longint from_cycle;
    set_eth();
    set_port(0, 2);
    for (int f = 0; f < 8; f++) set_flow(f, 0, 8, 1, 0, 256);  // one page per message
    for (int f = 0; f < 8; f++) add_entry(0, f);
    traffic.pack_messages = 64;
    start();
    traffic.use_enabled_flows();

    // 8 flows x 180 BFs at once
    from_cycle = env.cycle + 10 * BF_CYCLES;
    traffic.burst_due = env.cycle + 2;
    traffic.pool_maybe = 1'b1;
    traffic.make(from_cycle, from_cycle + 180 * BF_CYCLES);
    dl.wait_idle(200 * BF_CYCLES);
    dl.sample_pages();
    hfh_log::info($sformatf("%0d of %0d pages in use after the burst", dl.peak_pages,
                            dl.pool_pages));

    // Normal traffic once the burst has played
    traffic.burst_due = -1;
    traffic.pool_maybe = 1'b0;
    run_bfs(150);
    standard_traffic(60);
    bfs = 400;
    finish_traffic();
  endtask

  virtual task final_checks();
    longint lo, hi;
    super.final_checks();
    dl.model.expected_pool(lo, hi);
    if (lo == 0) dl.model.error("no message found the pool empty");
  endtask
endclass
