// Downlink table switch under traffic. Flows are added, removed, reordered
// and moved to other offsets, on one port with the entry indices of the next
// port shifted, or on every port with the placement mode changed on two.
// Each port's radio frame boundary falls 60 + 25p BFs after local time locks.
// With move set, flow 1, which the first switch takes off port 0, is then
// disabled, given port 1 and enabled again, and a second switch adds it to
// port 1, since a flow changes port only while it is disabled.
class dl_switch_test extends dl_base_test;
  bit all_ports;
  bit move;
  int new_copy;
  longint accepted;
  bit [NUM_PORTS-1:0] locked_ports;  // ports that flip with a pending copy
  int chunk_bfs = 400;

  function new(hfh_env env, string name, bit all_ports, bit move = 1'b0);
    super.new(env, name);
    this.all_ports = all_ports;
    this.move = move;

    // A switch takes up to two radio frames to play
    env.cycle_limit = (move ? 4 : 3) * RF_CYCLES;
  endfunction

  function longint boundary_offset(int port);
    return longint'(60 + 25 * port) * BF_CYCLES + 7 * port;
  endfunction

  // COPY A AND COPY B
  function void setup_one_port();
    set_eth();
    set_port(0, 5, boundary_offset(0), 1'b0);
    set_port(1, 3, boundary_offset(1));
    set_flow(0, 0, 16, 2, 1);
    set_flow(1, 0, 12, 3, 2);
    set_flow(2, 0, 10, 4, 2);
    set_flow(3, 0, 8, 2, 0);  // added
    set_flow(6, 0, 14, 1, 3);  // added
    set_flow(4, 1, 9, 2, 1);
    set_flow(5, 1, 11, 3, 2);
    env.cfg.dl_table[0].add(0, 0, 0);
    env.cfg.dl_table[0].add(0, 1, 100);
    env.cfg.dl_table[0].add(0, 2, 300);
    add_entry(1, 4);
    add_entry(1, 5);
  endfunction

  // Flow 1 leaves, flows 3 and 6 join, flows 2 and 0 swap order and offsets.
  // Port 0 gains an entry, so port 1's entries move up by one index.
  function void next_one_port(hfh_table copy);
    copy.clear();
    copy.packed_port[1] = 1'b1;
    copy.add(0, 3, 0);
    copy.add(0, 2, 40);
    copy.add(0, 0, 200);
    copy.add(0, 6, 600);
    copy.add(1, 4);
    copy.add(1, 5);
  endfunction

  function void setup_all_ports();
    set_eth();
    set_port(0, 2, boundary_offset(0));
    set_port(1, 4, boundary_offset(1), 1'b0);
    set_port(2, 7, boundary_offset(2));
    set_port(3, 11, boundary_offset(3), 1'b0);
    set_flow(0, 0, 12, 2, 1);
    set_flow(1, 0, 10, 3, 0);
    set_flow(8, 0, 8, 2, 2);  // added
    set_flow(2, 1, 16, 3, 2);
    set_flow(3, 1, 9, 4, 1);
    set_flow(9, 1, 20, 1, 3);  // added
    set_flow(4, 2, 15, 6, 3);
    set_flow(5, 2, 12, 8, 2);
    set_flow(6, 2, 18, 4, 1);
    set_flow(7, 3, 14, 5, 2);
    set_flow(10, 3, 11, 7, 3);
    set_flow(11, 3, 8, 6, 1);  // added
    add_entry(0, 0);
    add_entry(0, 1);
    env.cfg.dl_table[0].add(1, 2, 0);
    env.cfg.dl_table[0].add(1, 3, 200);
    add_entry(2, 4);
    add_entry(2, 5);
    add_entry(2, 6);
    env.cfg.dl_table[0].add(3, 7, 100);
    env.cfg.dl_table[0].add(3, 10, 800);
  endfunction

  // Port 0 drops flow 0 and packs flow 1 at offset 0, port 1 swaps its two
  // flows and adds one, port 2 turns flexible in reverse order, port 3 turns
  // packed in reverse order with one more flow.
  function void next_all_ports(hfh_table copy);
    copy.clear();
    copy.packed_port[0] = 1'b1;
    copy.add(0, 1);
    copy.add(0, 8);
    copy.add(1, 3, 20);
    copy.add(1, 2, 300);
    copy.add(1, 9, 500);
    copy.add(2, 6, 0);
    copy.add(2, 5, 400);
    copy.add(2, 4, 1000);
    copy.packed_port[3] = 1'b1;
    copy.add(3, 10);
    copy.add(3, 7);
    copy.add(3, 11);
  endfunction

  // Flow 1 joins port 1 at the end
  function void moved_one_port(hfh_table copy);
    next_one_port(copy);
    copy.add(1, 1);
  endfunction

  // SWITCH
  task automatic request_switch(bit second = 1'b0);
    bit [31:0] status;
    new_copy = dl.table_copy ^ 1;
    if (second) moved_one_port(env.cfg.dl_table[new_copy]);
    else if (all_ports) next_all_ports(env.cfg.dl_table[new_copy]);
    else next_one_port(env.cfg.dl_table[new_copy]);
    env.regs.write_table(1'b1, new_copy);
    dl.write(HFH_CTRL, env.regs.ctrl | HFH_CTRL_DL_SWITCH_MASK);
    for (int i = 0; i < 200; i++) begin
      dl.read(HFH_TABLE_STATUS, status);
      if (((status & HFH_TABLE_STATUS_DL_COPY_MASK) != 0) == new_copy[0]) break;
      if (status & HFH_TABLE_STATUS_DL_REFUSED_MASK) break;
    end
    accepted = env.cycle;
    if (((status & HFH_TABLE_STATUS_DL_COPY_MASK) != 0) != new_copy[0]) begin
      bit [31:0] check;
      dl.read(HFH_DL_CHECK, check);
      dl.model.error($sformatf("downlink switch not accepted, TABLE_STATUS %08x, DL_CHECK %08x",
                               status, check));
      return;
    end
    dl.model.switch_table(env.cfg, new_copy, accepted);
    dl.table_copy = new_copy;
    foreach (env.cfg.port[p]) locked_ports[p] = env.cfg.port[p].enable;

    // Disabled ports flip at once, the others wait for their boundary
    expect_status(status, 1'b1, 1'b0, ~locked_ports, '0, "after the switch is accepted");
  endtask

  function void expect_status(bit [31:0] status, bit busy, bit done,
                              bit [NUM_PORTS-1:0] new_ports, bit [NUM_PORTS-1:0] pending,
                              string when);
    bit [NUM_PORTS-1:0] port_copy = new_copy[0] ? new_ports : ~new_ports;
    bit [31:0] wanted = (32'(new_copy) << HFH_TABLE_STATUS_DL_COPY_SHIFT) |
        (32'(busy) << HFH_TABLE_STATUS_DL_BUSY_SHIFT) |
        (32'(done) << HFH_TABLE_STATUS_DL_DONE_SHIFT) |
        (32'(port_copy) << HFH_TABLE_STATUS_DL_PORT_COPY_SHIFT) |
        (32'(pending) << HFH_TABLE_STATUS_DL_PORT_PENDING_SHIFT);
    bit [31:0] mask = HFH_TABLE_STATUS_DL_COPY_MASK | HFH_TABLE_STATUS_DL_BUSY_MASK |
        HFH_TABLE_STATUS_DL_DONE_MASK | HFH_TABLE_STATUS_DL_REFUSED_MASK |
        HFH_TABLE_STATUS_DL_PORT_COPY_MASK | HFH_TABLE_STATUS_DL_PORT_PENDING_MASK;
    if ((status & mask) != wanted)
      dl.model.error($sformatf("TABLE_STATUS %08x %s, expected %08x in the downlink fields",
                               status, when, wanted));
  endfunction

  // Traffic in chunks up to the cycle given. The middle of a long wait stays
  // quiet and plays zeros, which keeps the run short.
  task automatic traffic_until(longint end_cycle);
    longint began = env.cycle;
    while (env.cycle < end_cycle) begin
      if (env.cycle < began + 600 * BF_CYCLES || end_cycle - env.cycle < 800 * BF_CYCLES)
        standard_traffic(chunk_bfs);
      run_bfs(chunk_bfs);
    end
  endtask

  // One switch from its request to the port's next radio frame
  task automatic switch_under_traffic(bit second);
    bit [31:0] status;
    longint last_flip = 0;
    longint last_apply = 0;
    request_switch(second);
    foreach (locked_ports[p]) begin
      longint apply_at = dl.model.switch_cycle(p);
      if (!locked_ports[p]) continue;
      if (apply_at - RF_CYCLES > last_flip) last_flip = apply_at - RF_CYCLES;
      if (apply_at > last_apply) last_apply = apply_at;
    end

    // Every port flipped, each still plays its previous copy
    traffic_until(last_flip + 4 * BF_CYCLES);
    dl.read(HFH_TABLE_STATUS, status);
    expect_status(status, 1'b0, 1'b1, '1, locked_ports, "after every port flipped");
    dl.write(HFH_CTRL, env.regs.ctrl | HFH_CTRL_DL_SWITCH_MASK, 1'b1);
    dl.write(HFH_DL_TABLE_ENTRY(new_copy ^ 1, 63), 32'h0, 1'b1);
    dl.read(HFH_ERR_STATUS, status);
    if ((status & HFH_ERR_DL_SWITCHED_MASK) == 0)
      dl.model.error("ERR_STATUS.DL_SWITCHED not set after every port flipped");
    dl.write(HFH_ERR_STATUS, HFH_ERR_DL_SWITCHED_MASK);

    // Flow 1 gets no more traffic on port 0 before it moves
    if (move && !second) begin
      foreach (traffic.flows[i]) if (traffic.flows[i] == 1) traffic.flows.delete(i);
    end

    // The new copy plays on every port
    traffic_until(last_apply + 4 * BF_CYCLES);
    dl.read(HFH_TABLE_STATUS, status);
    expect_status(status, 1'b0, 1'b1, '1, '0, "after every port's next radio frame");
  endtask

  // Flow 1 to port 1, with the link quiet while its frames drain
  task automatic move_flow();
    longint at;
    dl.driver.hold = 1'b1;
    while (dl.driver.current != null) env.wait_cycles(1);
    foreach (dl.driver.pending[i])
      foreach (dl.driver.pending[i].messages[j])
        if (dl.driver.pending[i].messages[j].flow == 1)
          dl.model.error("flow 1 still has frames waiting when it moves");
    at = env.cycle + 2;
    dl.model.flow_disabled(1, at);
    dl.disable_flow(1);
    env.cfg.dl_flow[1].port = PORT_W'(1);
    env.cfg.dl_flow[1].enable = 1'b1;
    dl.model.flows[1].port = 1;
    at = env.cycle;
    dl.write_flow(1);
    dl.model.flow_enabled(1, at);
    dl.driver.hold = 1'b0;
    traffic.flows.push_back(1);
    traffic.next_seq[1] = 0;
  endtask

  virtual task body();
    if (all_ports) setup_all_ports();
    else setup_one_port();
    start();
    foreach (dl.model.flows[f]) if (dl.model.flows[f].enable) traffic.flows.push_back(f);
    standard_traffic(40);
    run_bfs(20);
    switch_under_traffic(1'b0);
    if (move) begin
      move_flow();
      run_bfs(10);
      switch_under_traffic(1'b1);
    end
    standard_traffic(150);
    bfs = 150;
    finish_traffic();
  endtask
endclass
