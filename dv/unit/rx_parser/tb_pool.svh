// PAGE BUFFER MODEL
// Row writes with byte enables into per-flow rings, pages taken on first write,
// valid bits set by accepted commits. Answers come back in order after a random delay.

byte unsigned pool_ring[int];  // flow << 24 | ring byte
bit pool_page[int];
int pool_pages = 0;
bit pool_valid[int];
int writes_outstanding = 0;
int slot_writes_open[int];  // flow * 256 + slot
int done_slot[$];

longint done_due[$];
bit done_nopage[$];
longint vq_due[$];
bit vq_answer[$];
int vq_key[$];  // flow * 256 + slot
bit vq_sent[$];
int vq_count = 0;
longint commit_due[$];
hfh_commit_result_e commit_answer[$];
longint last_activity = 0;
logic vq_ready_random = 1'b0;
logic commit_ready_random = 1'b0;
logic [3:0] check_busy;
int sweep_index = NUM_FLOWS;
logic sweep_on;
logic [1:0] sweep_bank;
logic commit_taken;
logic [3:0] query_bank_free;

// A restart flushes the port's enabled flows. Their valid bits clear at once, the
// flows are busy from the next cycle, their rows are dropped while busy, and a
// commit taken in the restart cycle or while busy is answered as flushed. By
// default every flow is busy for FLUSH_CYCLES. With flush_in_order the page
// buffer's walk is followed instead: the busy flows of all ports are walked one
// at a time in flow order from three cycles after the restart, each for its
// flush_walk cycles.
localparam int FLUSH_CYCLES = 24;
localparam int FLUSH_WALK_MIN = 9;
longint flush_until[NUM_FLOWS];
bit flush_in_order = 1'b0;
int flush_walk[NUM_FLOWS] = '{default: FLUSH_WALK_MIN};

function automatic longint due_time();
  return cycle + longint'($urandom_range(rsp_delay_max, 1));
endfunction

function automatic void pool_clear();
  for (int f = 0; f < NUM_FLOWS; f++) flush_until[f] = 0;
  flow_busy <= '0;
  pool_ring.delete();
  pool_page.delete();
  pool_pages = 0;
  pool_valid.delete();
  writes_outstanding = 0;
  done_due.delete();
  done_nopage.delete();
  done_slot.delete();
  slot_writes_open.delete();
  vq_due.delete();
  vq_answer.delete();
  vq_key.delete();
  vq_sent.delete();
  vq_count = 0;
  commit_due.delete();
  commit_answer.delete();
endfunction

always @(posedge clk) begin
  if (!rst_n || dl_clear) begin
    pool_clear();
    wr_done <= 1'b0;
    vq_rsp_valid <= 1'b0;
    commit_rsp_valid <= 1'b0;
  end else begin
    // Row writes
    if (wr_valid && wr_ready) begin
      automatic int flow = int'(wr.addr.flow);
      automatic int page = flow * 4096 + int'(wr.addr.page_slot);
      automatic bit nopage = 1'b0;
      automatic bit dropped = flow_busy[flow];
      automatic int first_lane = 0;
      automatic int slot_key;
      last_activity = cycle;
      while (first_lane < ROW_BYTES - 1 && !wr.byte_enable[first_lane]) first_lane++;
      slot_key = flow * 256 + (int'(wr.addr.page_slot) * PAGE_BYTES + int'(wr.addr.row) * ROW_BYTES
                               + first_lane) / int'(flow_cfg[flow].slot_bytes);
      if (!slot_writes_open.exists(slot_key)) slot_writes_open[slot_key] = 0;
      slot_writes_open[slot_key]++;
      done_slot.push_back(slot_key);
      if (wr.byte_enable == '0) fail("row write without byte enables");
      if (dropped) begin
        // Row of a busy flow, dropped without a no-page answer
      end else if (!pool_page.exists(page)) begin
        if (pool_pages < page_limit) begin
          pool_page[page] = 1'b1;
          pool_pages++;
        end else begin
          nopage = 1'b1;
        end
      end
      if (!nopage && !dropped) begin
        for (int b = 0; b < ROW_BYTES; b++) begin
          if (wr.byte_enable[b]) begin
            automatic int ring_byte = int'(wr.addr.page_slot) * PAGE_BYTES + int'(wr.addr.row) * ROW_BYTES + b;
            automatic int key = (flow << 24) | ring_byte;
            automatic byte unsigned value = wr.data[8*b+:8];
            automatic int slot = ring_byte / int'(flow_cfg[flow].slot_bytes);
            if (pool_valid.exists(flow * 256 + slot)) begin
              fail($sformatf("write into committed slot, flow %0d ring byte %0d", flow, ring_byte));
            end
            if (!allow_any.exists(key)
                && !(allow_value.exists(key) && allow_value[key][value])) begin
              fail($sformatf("unexpected write, flow %0d ring byte %0d value %02x", flow,
                             ring_byte, value));
            end
            pool_ring[key] = value;
          end
        end
      end
      writes_outstanding++;
      done_due.push_back(due_time());
      done_nopage.push_back(nopage);
    end
    if (done_due.size() != 0 && done_due[0] <= cycle) begin
      void'(done_due.pop_front());
      wr_done <= 1'b1;
      wr_nopage <= done_nopage.pop_front();
      slot_writes_open[done_slot.pop_front()]--;
      writes_outstanding--;
    end else begin
      wr_done <= 1'b0;
      wr_nopage <= 1'($urandom);
    end

    // Valid-bit queries, sent to their banks oldest first and answered in order
    if (vq_valid && vq_ready) begin
      last_activity = cycle;
      vq_key.push_back(int'(vq_flow) * 256 + int'(vq_slot));
      vq_sent.push_back(1'b0);
      vq_due.push_back(0);
      vq_answer.push_back(1'b0);
    end
    foreach (vq_key[i]) begin
      if (!vq_sent[i] && query_bank_free[2'(vq_key[i] / 256)]) begin
        vq_sent[i] = 1'b1;
        vq_due[i] = due_time();
        vq_answer[i] = pool_valid.exists(vq_key[i]);
        break;
      end
    end
    if (vq_key.size() != 0 && vq_sent[0] && vq_due[0] <= cycle) begin
      void'(vq_key.pop_front());
      void'(vq_sent.pop_front());
      void'(vq_due.pop_front());
      vq_rsp_valid <= 1'b1;
      vq_rsp_set <= vq_answer.pop_front();
    end else begin
      vq_rsp_valid <= 1'b0;
      vq_rsp_set <= 1'($urandom);
    end
    vq_count = vq_key.size();

    // Flush of restarted ports
    if (renumber != '0) begin
      automatic longint walk_end = cycle + 3;
      for (int f = 0; f < NUM_FLOWS; f++) begin
        if (flow_busy[f] && flush_until[f] > walk_end) walk_end = flush_until[f];
      end
      for (int f = 0; f < NUM_FLOWS; f++) begin
        if (renumber[flow_cfg[f].port] && flow_cfg[f].enable) begin
          if (flush_in_order) begin
            if (!flow_busy[f] || flush_until[f] <= cycle) begin
              walk_end += flush_walk[f];
              flush_until[f] = walk_end;
            end
          end else begin
            flush_until[f] = cycle + FLUSH_CYCLES;
          end
          for (int slot = 0; slot < 256; slot++) pool_valid.delete(f * 256 + slot);
        end
      end
    end
    for (int f = 0; f < NUM_FLOWS; f++) flow_busy[f] <= (cycle < flush_until[f]);

    // Commits
    if (commit_valid && commit_ready) begin
      automatic hfh_commit_result_e result;
      automatic int key = int'(commit.flow) * 256 + int'(commit.slot);
      last_activity = cycle;
      if (slot_writes_open.exists(key) && slot_writes_open[key] != 0) begin
        fail($sformatf("commit of flow %0d slot %0d before its writes are done", commit.flow,
                       commit.slot));
      end
      got_commits.push_back('{flow: commit.flow, port: commit.port, slot: commit.slot,
                              rfn: commit.rfn, z: commit.z, x: commit.x});
      if (forced_result.exists(commits_seen)) result = forced_result[commits_seen];
      else if (cycle < flush_until[commit.flow]) result = COMMIT_FLUSHED;
      else if (pool_valid.exists(key)) result = COMMIT_DUPLICATE;
      else result = COMMIT_ACCEPTED;
      commits_seen++;
      if (result == COMMIT_ACCEPTED) pool_valid[key] = 1'b1;
      commit_due.push_back(due_time());
      commit_answer.push_back(result);
    end
    if (commit_due.size() != 0 && commit_due[0] <= cycle) begin
      void'(commit_due.pop_front());
      commit_rsp_valid <= 1'b1;
      commit_rsp_result <= commit_answer.pop_front();
    end else begin
      commit_rsp_valid <= 1'b0;
      commit_rsp_result <= hfh_commit_result_e'($urandom_range(3));
    end
  end

  wr_ready <= !chance(wr_stall_pct);
  vq_ready_random <= !chance(vq_stall_pct);
  commit_ready_random <= !chance(commit_stall_pct);
end

// VALID-BIT BANKS
// The valid bits sit in four banks chosen by flow bits 1:0, each taking one
// operation per cycle. The release sweep clears one flow per cycle from the
// start of every BF, a commit takes its bank ahead of the sweep, and a query
// goes only to a bank that neither takes. Up to eight queries wait for their
// banks. With shared_banks the playout's checks of port p's flows also hold
// bank p for 16 cycles from cycle 29p of every BF, ahead of everything else,
// and a query is taken only when its bank is free, as in valid banks without
// a check copy or query buffer.
always_comb begin
  int bf_cycle;
  bf_cycle = int'(cycle % longint'(BF_CYCLES));
  for (int p = 0; p < 4; p++) begin
    check_busy[p] = shared_banks && ((bf_cycle - 29 * p + BF_CYCLES) % BF_CYCLES < 16);
  end
  sweep_on = (sweep_index < NUM_FLOWS) && flow_cfg[sweep_index % NUM_FLOWS].enable;
  sweep_bank = 2'(sweep_index);
  commit_ready = commit_ready_random && !check_busy[commit.flow[1:0]];
  commit_taken = commit_valid && commit_ready;
  for (int b = 0; b < 4; b++) begin
    query_bank_free[b] = !check_busy[b] && !(commit_taken && (commit.flow[1:0] == 2'(b)))
                         && !(sweep_on && (sweep_bank == 2'(b)));
  end
  vq_ready = vq_ready_random && (shared_banks ? query_bank_free[vq_flow[1:0]] : (vq_count < 8));
end

always @(posedge clk) begin
  if (cycle % longint'(BF_CYCLES) == 0) begin
    sweep_index <= 0;
  end else if (sweep_index < NUM_FLOWS) begin
    if (!sweep_on || (!check_busy[sweep_bank] && !(commit_taken && (commit.flow[1:0] == sweep_bank)))) begin
      sweep_index <= sweep_index + 1;
    end
  end
end

// COUNTER EVENT QUEUES
// Same depth and room rule as the register block queues, drained at random.
localparam int EVT_QUEUE_DEPTH = 8;
localparam int EVT_QUEUE_RESERVE = 5;
int evt_queue_count[2] = '{0, 0};

always_comb begin
  for (int i = 0; i < 2; i++) begin
    evt_ready[i] = (evt_queue_count[i] <= EVT_QUEUE_DEPTH - EVT_QUEUE_RESERVE);
  end
end

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    evt_queue_count <= '{0, 0};
  end else begin
    for (int i = 0; i < 2; i++) begin
      bit pop;
      pop = (evt_queue_count[i] != 0) && chance(evt_drain_pct);
      if (flow_evt[i].valid && !pop && (evt_queue_count[i] == EVT_QUEUE_DEPTH)) begin
        fail($sformatf("flow event %0d raised into a full counter queue", i));
      end
      evt_queue_count[i] <= evt_queue_count[i] + int'(flow_evt[i].valid) - int'(pop)
                            - int'(flow_evt[i].valid && !pop && (evt_queue_count[i] == EVT_QUEUE_DEPTH));
    end
  end
end

// EVENT MONITOR
always @(posedge clk) begin
  if (rst_n) begin
    for (int i = 0; i < 2; i++) begin
      if (flow_evt[i].valid) begin
        got_flow_cnt[flow_evt[i].id][flow_evt[i].flow]++;
        last_activity = cycle;
      end
      if (global_evt[i].valid) begin
        got_global_cnt[global_evt[i].id]++;
        last_activity = cycle;
      end
    end
  end
end

// LATENCY
// From the tlast of a frame to the end of its commits, for frames that found the
// ingress FIFO empty. Measured through the parser's frame-done pulse.
longint tlast_cycle[$];
bit tlast_quiet[$];
bit frame_quiet = 1'b0;
bit monitor_in_frame = 1'b0;
longint worst_latency = 0;

always @(posedge clk) begin
  if (!rst_n || dl_clear) begin
    tlast_cycle.delete();
    tlast_quiet.delete();
    monitor_in_frame = 1'b0;
  end else begin
    if (tvalid && tready && !monitor_in_frame) begin
      frame_quiet = (u_dut.u_ingress.ram_count == 0) && !u_dut.ig_fc_valid;
    end
    if (tvalid && tready) monitor_in_frame = !tlast;
    if (tvalid && tready && tlast) begin
      tlast_cycle.push_back(cycle);
      tlast_quiet.push_back(frame_quiet);
    end
    if (u_dut.cm_ck_frame_done && tlast_cycle.size() != 0) begin
      automatic longint took = cycle - tlast_cycle.pop_front();
      if (tlast_quiet.pop_front() && took > worst_latency) worst_latency = took;
    end
  end
end

function automatic void final_checks();
  for (int id = 0; id < NUM_FLOW_CNT; id++) begin
    for (int f = 0; f < NUM_FLOWS; f++) begin
      if (got_flow_cnt[id][f] != exp_flow_cnt[id][f]) begin
        fail($sformatf("flow counter %s flow %0d: got %0d expected %0d",
                       hfh_flow_cnt_e'(id), f, got_flow_cnt[id][f], exp_flow_cnt[id][f]));
      end
    end
  end
  for (int id = 0; id < NUM_GLOBAL_CNT; id++) begin
    if (got_global_cnt[id] != exp_global_cnt[id]) begin
      fail($sformatf("global counter %s: got %0d expected %0d", hfh_global_cnt_e'(id),
                     got_global_cnt[id], exp_global_cnt[id]));
    end
  end
  if (got_commits.size() != exp_commits.size()) begin
    fail($sformatf("%0d commits, expected %0d", got_commits.size(), exp_commits.size()));
  end
  foreach (exp_commits[i]) begin
    if (i < got_commits.size() && got_commits[i] != exp_commits[i]) begin
      fail($sformatf("commit %0d: got flow %0d slot %0d (%0d,%0d,%0d) expected flow %0d slot %0d (%0d,%0d,%0d)",
                     i, got_commits[i].flow, got_commits[i].slot, got_commits[i].rfn,
                     got_commits[i].z, got_commits[i].x, exp_commits[i].flow,
                     exp_commits[i].slot, exp_commits[i].rfn, exp_commits[i].z,
                     exp_commits[i].x));
      break;
    end
  end
  foreach (exp_ring[key]) begin
    if (!pool_ring.exists(key) || pool_ring[key] != exp_ring[key]) begin
      fail($sformatf("ring flow %0d byte %0d: got %02x expected %02x", key >> 24,
                     key & 24'hffffff, pool_ring.exists(key) ? pool_ring[key] : 0,
                     exp_ring[key]));
      break;
    end
  end
  for (int id = 0; id < NUM_GLOBAL_CNT; id++) begin
    if (exp_global_cnt[id] != 0) $display("  %s %0d", hfh_global_cnt_e'(id), exp_global_cnt[id]);
  end
  for (int id = 0; id < NUM_FLOW_CNT; id++) begin
    int total = 0;
    for (int f = 0; f < NUM_FLOWS; f++) total += exp_flow_cnt[id][f];
    if (total != 0) $display("  %s %0d", hfh_flow_cnt_e'(id), total);
  end
  tunnel_checks();
  $display("worst tlast to commit end after an empty ingress FIFO: %0d cycles", worst_latency);
  $display("%0d frames sent, %0d commits, %0d accepted bytes checked", frames_sent,
           got_commits.size(), exp_ring.size());
endfunction
