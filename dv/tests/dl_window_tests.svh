// A message one BF too late and one just beyond the early limit, next to
// ordinary traffic on another flow
class dl_late_early_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    dl_message late;
    dl_message early;
    longint a_in;
    longint a_out;
    longint send_at;
    set_eth();
    set_port(0, 3);
    set_flow(0, 0, 16, 2, 1);
    set_flow(1, 0, 8, 2, 0);
    add_entry(0, 0);
    add_entry(0, 1);
    start();
    traffic.flows = '{0};
    standard_traffic(bfs);

    // Late by one BF
    a_in = port_bf(0) + 20;
    late = single(1, a_in, dl.model.begin_cycle(0, a_in) + BF_CYCLES);

    // Early by one BF past the limit, sent mid-BF on a quiet link
    send_at = dl.model.begin_cycle(0, port_bf(0) + 40) + 40;
    early_bounds(1, send_at, a_in, a_out);
    early = single(1, a_out, send_at);
    finish_traffic();
    if (late.mask != (dl_mask_t'(1) << DL_LATE))
      dl.model.error($sformatf("late probe judged %s", dl_outcome_names(late.mask)));
    if (early.mask != (dl_mask_t'(1) << DL_EARLY))
      dl.model.error($sformatf("early probe judged %s", dl_outcome_names(early.mask)));
  endtask

  // Last first BF sure to be inside the window and first sure to be early for a
  // single-message frame whose tlast lands at send_at
  function void early_bounds(int flow, longint send_at, output longint a_in, output longint a_out);
    dl_frame probe = new(-1);
    dl_message message = new(-1);
    dl_flow_setup setup = dl.model.flows[flow];
    longint a = dl.time_base.port_bf_at(setup.port, send_at) + 3;
    a = a - (a % setup.n()) + setup.n();
    probe.first_cycle = send_at - 2;
    probe.last_cycle = send_at;
    message.flow = flow;
    message.port = setup.port;
    message.data = new[setup.data_bytes()];
    a_in = -1;
    a_out = -1;
    for (int i = 0; i < 512; i++, a += setup.n()) begin
      dl_check_e check;
      message.abs_bf = a;
      check = dl.model.early_check(message, probe);
      if (check == DL_CHECK_NO) a_in = a;
      if (check == DL_CHECK_YES) begin
        a_out = a;
        break;
      end
    end
    hfh_log::info($sformatf("flow %0d window from BF %0d: last inside +%0d, first early +%0d",
                            flow, dl.time_base.port_bf_at(setup.port, send_at) + 3,
                            a_in - dl.time_base.port_bf_at(setup.port, send_at) - 3,
                            a_out - dl.time_base.port_bf_at(setup.port, send_at) - 3));
  endfunction
endclass

// Messages at the early limit and one past it, held until they play
class dl_early_limit_test extends dl_late_early_test;
  int n_log2;

  function new(hfh_env env, string name, int n_log2);
    super.new(env, name);
    this.n_log2 = n_log2;
  endfunction

  virtual task body();
    longint a_in;
    longint a_out;
    longint send_at;
    longint play_position;
    dl_message at_limit[$];
    dl_message past_limit[$];
    set_eth();
    set_port(0, 2);
    if (n_log2 == 0) set_flow(0, 0, 8, 1, 0);  // 2 data bytes in a 4-byte slot
    else set_flow(0, 0, 12, 2, n_log2);
    add_entry(0, 0);
    start();

    // Several sends, each at another phase of the page slots
    for (int round = 0; round < 4; round++) begin
      send_at = dl.model.begin_cycle(0, port_bf(0) + 3) + 30 + 7 * round;
      early_bounds(0, send_at, a_in, a_out);
      play_position = dl.time_base.port_bf_at(0, send_at) + 3;
      if (a_in - play_position < 150)
        dl.model.error($sformatf("window of %0d BFs, under 150", a_in - play_position));
      // Later rounds step back and forth from the limit to keep their slots apart
      at_limit.push_back(single(0, a_in - round * dl.model.flows[0].n(), send_at));
      past_limit.push_back(single(0, a_out + round * dl.model.flows[0].n(), send_at + 12));
      run_bfs(5 + 9 * round);
    end
    finish_traffic();
    foreach (at_limit[i]) begin
      if (at_limit[i].mask != (dl_mask_t'(1) << DL_ACCEPTED))
        dl.model.error($sformatf("%s at the limit judged %s", at_limit[i].describe(),
                                 dl_outcome_names(at_limit[i].mask)));
      if (past_limit[i].mask != (dl_mask_t'(1) << DL_EARLY))
        dl.model.error($sformatf("%s past the limit judged %s", past_limit[i].describe(),
                                 dl_outcome_names(past_limit[i].mask)));
    end
  endtask
endclass

// Tlast swept across the cycle in which the playout begins the first BF
class dl_tlast_sweep_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    longint first;
    int late = 0;
    int played = 0;
    dl_message probes[$];
    int offsets[$];
    set_eth();
    set_port(0, 1, 37);
    set_flow(0, 0, 8, 2, 0);
    add_entry(0, 0);
    start();

    // One BF per offset, from 230 cycles early to 10 late
    first = port_bf(0) + 8;
    for (int offset = -230; offset <= 10; offset++) begin
      longint a = first + (offset + 230);
      probes.push_back(single(0, a, dl.model.begin_cycle(0, a) + offset));
      offsets.push_back(offset);
    end
    bfs = 250;
    finish_traffic();

    // Outcome per offset, late from some cycle on and never before it
    foreach (probes[i]) begin
      dl_message probe = probes[i];
      if (probe.mask == (dl_mask_t'(1) << DL_LATE)) late++;
      else if (probe.mask == (dl_mask_t'(1) << DL_ACCEPTED)) played++;
      else dl.model.error($sformatf("offset %0d left %s", offsets[i], dl_outcome_names(probe.mask)));
      if (i > 0 && probes[i-1].mask == (dl_mask_t'(1) << DL_LATE) &&
          probe.mask == (dl_mask_t'(1) << DL_ACCEPTED))
        dl.model.error($sformatf("accepted at offset %0d after a late one at %0d", offsets[i],
                                 offsets[i-1]));
    end
    hfh_log::info($sformatf("tlast sweep: %0d accepted, %0d late", played, late));
  endtask
endclass

// Sequence gap longer than the window, restarted by the fourth message
class dl_seq_gap_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    longint from_cycle;
    set_eth();
    set_port(0, 2);
    set_flow(0, 0, 10, 3, 1, 0, 8);
    add_entry(0, 0);
    traffic.lead_min = 12 * BF_CYCLES;
    traffic.lead_max = 12 * BF_CYCLES;
    start();
    traffic.use_enabled_flows();

    // In order, then a jump of 100, then in order again
    from_cycle = env.cycle + 20 * BF_CYCLES;
    traffic.make(from_cycle, from_cycle + 40 * BF_CYCLES);
    traffic.next_seq[0] += 100;
    traffic.make(from_cycle + 40 * BF_CYCLES, from_cycle + 80 * BF_CYCLES);

    // Backwards beyond the window as well
    traffic.next_seq[0] -= 300;
    traffic.make(from_cycle + 80 * BF_CYCLES, from_cycle + 120 * BF_CYCLES);
    bfs = 140;
    finish_traffic();
  endtask

  virtual task final_checks();
    longint lo, hi;
    super.final_checks();
    dl.model.expected_flow(0, DL_SEQUENCE, lo, hi);
    if (lo != 6) dl.model.error($sformatf("model expects %0d window failures, not 6", lo));
  endtask
endclass

// Window failures counted in message order across and within frames, with a
// failure that is also an in-frame duplicate leaving the run as it is
class dl_seq_run_test extends dl_base_test;
  longint next_bf;
  dl_message sent[$];
  dl_outcome_e wanted[$];

  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  // One frame with a message per sequence number, each in the next slot
  // unless it repeats the previous message's slot
  task automatic send(int seqs[$], dl_outcome_e outcomes[$], int repeat_index = -1);
    dl_message messages[$];
    foreach (seqs[i]) begin
      longint a = next_bf;
      if (i == repeat_index) a -= dl.model.flows[0].n();
      else next_bf += dl.model.flows[0].n();
      messages.push_back(dl.model.new_message(0, a, seqs[i]));
      sent.push_back(messages[i]);
      wanted.push_back(outcomes[i]);
    end
    dl.driver.push(frame_of(messages, env.cycle));
    run_bfs(2);
  endtask

  virtual task body();
    set_eth();
    set_port(0, 2);
    set_flow(0, 0, 10, 3, 1, 0, 8);
    add_entry(0, 0);
    start();
    next_bf = port_bf(0) + 20;
    next_bf -= next_bf % dl.model.flows[0].n();

    // In order
    for (int seq = 0; seq < 6; seq++) send('{seq}, '{DL_ACCEPTED});

    // Two failures, then the fourth of the run in the middle of a frame
    send('{100, 101}, '{DL_SEQUENCE, DL_SEQUENCE});
    send('{102, 103, 104}, '{DL_SEQUENCE, DL_ACCEPTED, DL_SEQUENCE});
    send('{105}, '{DL_ACCEPTED});

    // The second message repeats the first one's slot, so it fails the
    // window and the duplicate check and leaves the run at one
    send('{300, 300, 301, 302}, '{DL_SEQUENCE, DL_SEQUENCE, DL_SEQUENCE, DL_SEQUENCE}, 1);
    send('{303}, '{DL_ACCEPTED});
    send('{304, 305}, '{DL_ACCEPTED, DL_ACCEPTED});
    bfs = 80;
    finish_traffic();
  endtask

  virtual task final_checks();
    super.final_checks();
    foreach (sent[i]) begin
      if (sent[i].mask != (dl_mask_t'(1) << wanted[i]))
        dl.model.error($sformatf("%s judged %s, expected %s", sent[i].describe(),
                                 dl_outcome_names(sent[i].mask), wanted[i].name()));
    end
  endtask
endclass
