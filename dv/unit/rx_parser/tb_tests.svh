// TESTS

localparam int FLOW_A = 3;  // port 0, w 16, k 2, N 4, M 32, window 8
localparam int FLOW_B = 10;  // port 1, w 15, k 1, N 1, M 5
localparam int FLOW_C = 20;  // port 2, w 12, k 5, N 8, M 130, window 16
localparam int FLOW_D = 63;  // port 3, w 8, k 1, N 1, M 4, 16-byte messages
localparam int FLOW_E = 40;  // port 0, w 20, k 16, N 16, M 1280
localparam int SMALL_FLOWS[5] = '{63, 50, 51, 52, 53};
localparam int RATE_FLOWS[4] = '{30, 31, 32, 33};  // 32-byte messages
localparam int PACKED_FLOWS[3] = '{44, 45, 46};  // compressed, M 8, 16 and 9
localparam longint NOMINAL_BACKLOG_LIMIT = 4096;
localparam longint RATE_MIN_FRAME_LIMIT = 1_000_000;
localparam longint RATE_SHORT_MSG_LIMIT = 1_000_000;

int next_seq[NUM_FLOWS];
bit slot_used[int];

function automatic void default_config();
  eth_cfg = '0;
  eth_cfg.local_mac = 48'h02_00_00_00_00_01;
  eth_cfg.dest_mac = 48'h02_00_00_00_00_99;
  eth_cfg.src_mac = 48'h02_00_00_00_00_01;
  eth_cfg.vlan_tci = 16'h0005;
  eth_cfg.ethertype = 16'hAEFE;
  eth_cfg.revision = 4'd1;
  eth_cfg.type_iq = 8'h80;
  eth_cfg.type_cw = 8'h81;
  eth_cfg.max_data_field = 14'd1500;
  flow_cfg = '0;
  set_flow(FLOW_A, 0, 16, 2, 2, 32, 8);
  set_flow(FLOW_B, 1, 15, 1, 0, 5, 0);
  set_flow(FLOW_C, 2, 12, 5, 3, 130, 16);
  set_flow(FLOW_E, 0, 20, 16, 4, 1280, 100);
  foreach (SMALL_FLOWS[i]) set_flow(SMALL_FLOWS[i], i % 4, 8, 1, 0, 4, 0);
  foreach (RATE_FLOWS[i]) set_flow(RATE_FLOWS[i], i, 10, 8, 0, 20, 0);
  set_flow(PACKED_FLOWS[0], 1, 9, 5, 1, 24, 0);
  set_flow(PACKED_FLOWS[1], 2, 14, 13, 2, 224, 0);
  set_flow(PACKED_FLOWS[2], 3, 16, 3, 2, 28, 0);
  foreach (PACKED_FLOWS[i]) flow_cfg[PACKED_FLOWS[i]].compressed = 1'b1;
  flow_cfg[PACKED_FLOWS[0]].mantissa = WIDTH_W'(8);
  flow_cfg[PACKED_FLOWS[1]].mantissa = WIDTH_W'(16);
  flow_cfg[PACKED_FLOWS[2]].mantissa = WIDTH_W'(9);
  for (int p = 0; p < NUM_PORTS; p++) begin
    play_pos[p] = '{rfn: 8'd10, z: 8'd5, x: 8'd0};
    swept_pos[p] = '{rfn: 8'd10, z: 8'd4, x: 8'd254};
  end
endfunction

// A message for an unused slot of the flow within the window, x below 176
function automatic tb_msg fresh(int flow);
  int n = flow_n(flow);
  int x;
  tb_msg m;
  x = $urandom_range(175 / n) * n;
  for (int i = 0; i < 176 && slot_used.exists(flow * 256 + x / n); i += n) begin
    x = (x + n) % (176 / n * n);
  end
  slot_used[flow * 256 + x / n] = 1'b1;
  m = new(flow, next_seq[flow], 10, 5, x);
  next_seq[flow]++;
  return m;
endfunction

function automatic tb_msg at(int flow, int seq, int rfn, int z, int x);
  tb_msg m = new(flow, seq, rfn, z, x);
  return m;
endfunction

task automatic one(tb_msg m, bit judge = 1'b1);
  tb_frame fr = new();
  fr.msgs.push_back(m);
  send(fr, judge);
endtask

task automatic random_frames(int count, int flows[$], int max_msgs);
  repeat (count) begin
    tb_frame fr = new();
    int bytes = 0;
    int msgs = $urandom_range(max_msgs, 1);
    for (int i = 0; i < msgs; i++) begin
      int flow = flows[$urandom_range(flows.size() - 1)];
      int size = 12 + flow_data_bytes(flow) + 3;
      if (bytes + size > 1500) break;
      bytes += size;
      fr.msgs.push_back(fresh(flow));
    end
    fr.extra_pad = chance(20) ? $urandom_range(40) : 0;
    send(fr);
  end
endtask

// SCENARIOS
task automatic test_single();
  one(at(FLOW_A, 0, 10, 5, 8));
endtask

task automatic test_concat();
  tb_frame fr = new();
  fr.msgs.push_back(fresh(FLOW_B));
  fr.msgs.push_back(fresh(FLOW_A));
  fr.msgs.push_back(fresh(FLOW_C));
  fr.msgs.push_back(fresh(FLOW_D));
  fr.msgs.push_back(fresh(FLOW_B));
  send(fr);
  one(fresh(FLOW_E));
  random_frames(40, '{FLOW_A, FLOW_B, FLOW_C, FLOW_D}, 8);
  random_frames(4, '{FLOW_E}, 1);
endtask

task automatic test_checks();
  tb_frame fr;
  tb_msg m;

  // Revision, type and disabled flow
  m = fresh(FLOW_A);
  m.revision = 2;
  one(m);
  m = fresh(FLOW_B);
  m.msg_type = 'h81;
  one(m);
  m = fresh(FLOW_B);
  m.msg_type = 'h82;
  one(m);
  m = at(5, 0, 10, 5, 0);
  m.format = 'h08;
  m.n_byte = 0;
  m.data_len = 2;
  one(m);

  // Format field, log2 N, payload size, X alignment, Z range, flow byte
  m = fresh(FLOW_A);
  m.format = 'h0f;
  one(m);
  m = fresh(FLOW_A);
  m.n_byte = 3;
  one(m);
  m = fresh(FLOW_A);
  m.data_len = flow_data_bytes(FLOW_A) + 4;
  one(m);
  m = at(FLOW_A, 50, 10, 5, 6);
  one(m);
  m = at(FLOW_B, 50, 10, 150, 6);
  one(m);
  m = fresh(FLOW_C);
  m.flow_byte = 'h40 | FLOW_C;
  one(m);
  m = fresh(FLOW_C);
  m.format = 'h8c;
  one(m);

  // Late and early
  one(at(FLOW_A, 60, 10, 4, 252));
  one(at(FLOW_A, 61, 10, 5, 220));
  one(at(FLOW_A, 62, 10, 5, 216));
  one(at(FLOW_A, 63, 10, 6, 0));

  // Duplicates across frames and inside one frame
  one(at(FLOW_B, 70, 10, 5, 100));
  one(at(FLOW_B, 71, 10, 5, 100));
  fr = new();
  fr.msgs.push_back(at(FLOW_D, 72, 10, 5, 100));
  fr.msgs.push_back(at(FLOW_B, 73, 10, 5, 101));
  fr.msgs.push_back(at(FLOW_D, 74, 10, 5, 100));
  send(fr);

  // Several failures in one chain, good messages between them
  fr = new();
  fr.msgs.push_back(fresh(FLOW_C));
  m = fresh(FLOW_A);
  m.revision = 3;
  fr.msgs.push_back(m);
  fr.msgs.push_back(fresh(FLOW_B));
  fr.msgs.push_back(at(FLOW_D, 80, 9, 149, 255));
  fr.msgs.push_back(fresh(FLOW_D));
  send(fr);
endtask

task automatic test_overrun();
  tb_frame fr;
  tb_msg m;

  // Third message runs past the end, the first two stay
  fr = new();
  fr.msgs.push_back(fresh(FLOW_A));
  fr.msgs.push_back(fresh(FLOW_B));
  fr.msgs.push_back(fresh(FLOW_C));
  fr.msgs.push_back(fresh(FLOW_D));
  fr.cut_to = 14 + 44 + 16 + 12 + 60;
  send(fr);

  // Payload size larger than what follows, in the middle of a chain
  fr = new();
  fr.msgs.push_back(fresh(FLOW_B));
  m = fresh(FLOW_A);
  m.payload = 500;
  fr.msgs.push_back(m);
  fr.msgs.push_back(fresh(FLOW_D));
  send(fr);

  // C=1 on the last message with nothing after it
  fr = new();
  for (int i = 0; i < 4; i++) fr.msgs.push_back(fresh(FLOW_A));
  fr.msgs[3].concat = 1;
  send(fr);

  // A header cut by the end of the frame
  fr = new();
  for (int i = 0; i < 5; i++) fr.msgs.push_back(fresh(FLOW_D));
  fr.msgs[4].concat = 1;
  fr.extra_pad = 2;
  send(fr);

  one(fresh(FLOW_A));
endtask

task automatic test_excess();
  int counts[4] = '{64, 65, 66, 65};
  foreach (counts[c]) begin
    tb_frame fr = new();
    for (int i = 0; i < counts[c]; i++) begin
      int k = c * 67 + i;
      fr.msgs.push_back(at(SMALL_FLOWS[k / 176], i, 10, 5, k % 176));
    end
    if (c == 3) begin
      fr.msgs[64].payload = 400;
    end
    send(fr);
  end
  one(fresh(FLOW_C));
endtask

task automatic test_frames();
  tb_frame fr;

  // Bad frame with good messages, then its messages again in a good frame
  fr = new();
  fr.msgs.push_back(at(FLOW_A, 1, 10, 5, 40));
  fr.msgs.push_back(at(FLOW_B, 1, 10, 5, 40));
  fr.bad = 1'b1;
  send(fr);
  fr = new();
  fr.msgs.push_back(at(FLOW_A, 1, 10, 5, 40));
  fr.msgs.push_back(at(FLOW_B, 1, 10, 5, 40));
  send(fr);

  // Filters
  fr = new();
  fr.msgs.push_back(fresh(FLOW_A));
  fr.destination = 48'h02_00_00_00_00_02;
  send(fr);
  fr = new();
  fr.msgs.push_back(fresh(FLOW_A));
  fr.ethertype = 16'h0800;
  send(fr);
  fr = new();
  fr.msgs.push_back(fresh(FLOW_A));
  fr.vlan = 1'b1;
  send(fr);

  // Runt and oversize
  fr = new();
  fr.cut_to = 10;
  send(fr);
  fr = new();
  fr.cut_to = 13;
  fr.bad = 1'b1;
  send(fr);
  fr = new();
  for (int i = 0; i < 3; i++) fr.msgs.push_back(at(FLOW_C, 90 + i, 10, 5, 8 * i + 96));
  send(fr);
  wait_idle();
  eth_cfg.max_data_field = 14'd300;
  fr = new();
  for (int i = 0; i < 3; i++) fr.msgs.push_back(at(FLOW_C, 90 + i, 10, 5, 8 * i + 96));
  send(fr);
  fr = new();
  for (int i = 0; i < 2; i++) fr.msgs.push_back(at(FLOW_C, 95 + i, 10, 5, 8 * i + 136));
  send(fr);
  wait_idle();

  // VLAN tag required, VID compared
  eth_cfg.max_data_field = 14'd1500;
  eth_cfg.vlan_enable = 1'b1;
  eth_cfg.rx_vlan_check = 1'b1;
  fr = new();
  fr.msgs.push_back(fresh(FLOW_A));
  fr.vlan = 1'b1;
  send(fr);
  fr = new();
  fr.msgs.push_back(fresh(FLOW_B));
  fr.vlan = 1'b1;
  fr.tci = 16'h2006;
  send(fr);
  fr = new();
  fr.msgs.push_back(fresh(FLOW_B));
  send(fr);
  fr = new();
  fr.msgs.push_back(fresh(FLOW_D));
  fr.vlan = 1'b1;
  fr.tci = 16'he005;
  send(fr);
  wait_idle();
  eth_cfg.rx_vlan_check = 1'b0;
  fr = new();
  fr.msgs.push_back(fresh(FLOW_C));
  fr.vlan = 1'b1;
  fr.tci = 16'h0007;
  send(fr);
endtask

task automatic test_window();
  int seqs[12] = '{100, 103, 101, 96, 95, 112, 130, 140, 141, 141, 60, 142};
  tb_frame fr;
  foreach (seqs[i]) begin
    one(at(FLOW_A, seqs[i], 10, 5, 4 * i));
  end

  // Same flow several times in one frame, A moves only at commit
  fr = new();
  fr.msgs.push_back(at(FLOW_A, 150, 10, 5, 100));
  fr.msgs.push_back(at(FLOW_A, 149, 10, 5, 104));
  fr.msgs.push_back(at(FLOW_A, 143, 10, 5, 108));
  send(fr);

  // A window failure that is also late does not count towards the restart
  one(at(FLOW_A, 300, 10, 5, 112));
  one(at(FLOW_A, 310, 10, 4, 112));
  one(at(FLOW_A, 320, 10, 5, 116));
  one(at(FLOW_A, 330, 10, 5, 120));
  one(at(FLOW_A, 340, 10, 5, 124));
  one(at(FLOW_A, 341, 10, 5, 128));

  // Later messages of a flow in one frame are judged against the window as it was
  // when the frame began, not after the commits of earlier ones
  wait_idle();
  fr = new();
  fr.msgs.push_back(at(FLOW_A, 349, 10, 5, 140));
  for (int i = 0; i < 6; i++) fr.msgs.push_back(fresh(FLOW_D));
  fr.msgs.push_back(at(FLOW_A, 356, 10, 5, 144));
  send(fr);

  // A flow without a window, and sequence wrap
  one(at(FLOW_C, 65535, 10, 5, 0));
  one(at(FLOW_C, 3, 10, 5, 8));
  one(at(FLOW_C, 0, 10, 5, 16));
  one(at(FLOW_B, 9, 10, 5, 0));
  one(at(FLOW_B, 40000, 10, 5, 1));
endtask

task automatic test_limits();
  // Late limit on every flow, and the early limit and one BF below it
  int flows[5] = '{FLOW_A, FLOW_B, FLOW_C, FLOW_D, FLOW_E};
  foreach (flows[i]) begin
    int f = flows[i];
    int n = flow_n(f);
    int first_early = -1;
    one(at(f, 1, 10, 4, 256 - n));
    one(at(f, 2, 10, 5, 0));
    for (int x = 0; x < 256; x += n) begin
      if (first_early < 0 && is_early(f, 10, 5, x, flow_data_bytes(f))) first_early = x;
    end
    if (first_early < n) fail($sformatf("no early limit found for flow %0d", f));
    one(at(f, 3, 10, 5, first_early - n));
    one(at(f, 4, 10, 5, first_early));
    one(at(f, 5, 10, 6, 0));
  end
  wait_idle();

  // Radio frame number wrap between play position and message
  for (int p = 0; p < NUM_PORTS; p++) begin
    play_pos[p] = '{rfn: 8'd255, z: 8'd149, x: 8'd200};
    swept_pos[p] = '{rfn: 8'd255, z: 8'd149, x: 8'd198};
  end
  one(at(FLOW_B, 20, 0, 0, 3));
  one(at(FLOW_B, 21, 255, 149, 199));
  one(at(FLOW_B, 22, 255, 149, 201));
  one(at(FLOW_D, 23, 0, 0, 150));
  one(at(FLOW_D, 24, 0, 1, 0));
  one(at(FLOW_D, 25, 128, 0, 0));
endtask

task automatic test_pool();
  page_limit = 6;
  random_frames(20, '{FLOW_A, FLOW_B, FLOW_C}, 5);
endtask

task automatic test_commit_result();
  forced_result[1] = COMMIT_LATE;
  forced_result[3] = COMMIT_DUPLICATE;
  forced_result[4] = COMMIT_FLUSHED;
  random_frames(4, '{FLOW_A, FLOW_B, FLOW_C}, 3);
endtask

task automatic test_stress();
  gap_pct = 30;
  wr_stall_pct = 40;
  vq_stall_pct = 40;
  commit_stall_pct = 40;
  rsp_delay_max = 8;
  random_frames(60, '{FLOW_A, FLOW_B, FLOW_C, FLOW_D}, 10);
  random_frames(3, '{FLOW_E}, 1);
endtask

// Slowly drained counter queues must throttle the parser without losing an event
task automatic test_event_throttle();
  gap_pct = 10;
  commit_stall_pct = 20;
  rsp_delay_max = 8;
  evt_drain_pct = 15;
  slot_used.delete();
  repeat (6) begin
    tb_frame fr = new();
    repeat (40) fr.msgs.push_back(fresh(SMALL_FLOWS[$urandom_range(4)]));
    send(fr);
  end
  evt_drain_pct = 40;
  random_frames(20, '{FLOW_A, FLOW_B, FLOW_C, FLOW_D}, 10);
endtask

task automatic test_small();
  longint start;
  int beats = 0;
  slot_used.delete();
  repeat (14) begin
    tb_frame fr = new();
    repeat (60) fr.msgs.push_back(fresh(SMALL_FLOWS[$urandom_range(4)]));
    send(fr);
    beats += (fr.bytes.size() + 31) / 32;
  end
  start = cycle;
  wait_idle();
  $display("%0d beats of 16-byte messages in %0d cycles", beats, cycle - start - 300);
endtask

// Frames of 32-byte messages offered back to back must pass at 50 Gb/s
task automatic test_rate();
  longint start;
  longint bytes = 0;
  real rate;
  repeat (14) begin
    tb_frame fr = new();
    repeat (46) fr.msgs.push_back(fresh(RATE_FLOWS[$urandom_range(3)]));
    send(fr);
    bytes += fr.bytes.size();
  end
  wait (tvalid);
  start = cycle;
  wait_idle();
  rate = real'(bytes) / real'(cycle - start - 300);
  $display("%0d bytes in %0d cycles, %.2f bytes per cycle, line rate %.2f", bytes,
           cycle - start - 300, rate, LINE_BYTES_PER_CYCLE);
  if (rate < LINE_BYTES_PER_CYCLE) fail("32-byte messages slower than the line rate");
endtask

// Frames back to back on the same slots, with commits slowed down so that the
// second frame is checked while the first one still commits
task automatic test_adjacent();
  int waits = 0;
  commit_stall_pct = 70;
  rsp_delay_max = 6;
  fork
    forever begin
      @(posedge clk);
      if (u_dut.u_check.s4_wait) waits++;
    end
  join_none
  for (int i = 0; i < 6; i++) begin
    tb_frame fr = new();
    tb_msg m;
    // Accepted, then a duplicate in the next frame
    fr.msgs.push_back(at(FLOW_B, 10 * i, 10, 5, 20 + i));
    // Failing the window only, then a good message for the same slot
    m = at(FLOW_A, (i == 0) ? 500 : 900, 10, 5, 4 * i + 60);
    fr.msgs.push_back(m);
    for (int j = 0; j < 8; j++) fr.msgs.push_back(fresh(FLOW_D));
    send(fr);
    fr = new();
    fr.msgs.push_back(at(FLOW_B, 10 * i + 1, 10, 5, 20 + i));
    fr.msgs.push_back(at(FLOW_A, 500 + i, 10, 5, 4 * i + 60));
    send(fr);
    // A bad frame, then the same slot in a good one
    fr = new();
    fr.msgs.push_back(at(FLOW_C, i, 10, 5, 8 * i + 96));
    fr.bad = 1'b1;
    send(fr);
    fr = new();
    fr.msgs.push_back(at(FLOW_C, i, 10, 5, 8 * i + 96));
    send(fr);
  end
  wait_idle();
  $display("%0d cycles with a message waiting on the previous frame", waits);
  if (waits == 0) fail("no message waited on the previous frame's commits");
endtask

// Compressed flows, payload size from blocks of 12 samples
task automatic test_compressed();
  tb_msg m;
  for (int i = 0; i < 6; i++) one(fresh(PACKED_FLOWS[i % 2]));
  m = fresh(PACKED_FLOWS[0]);
  m.data_len = flow_data_bytes(PACKED_FLOWS[0]) - 1;
  one(m);
  m = fresh(PACKED_FLOWS[1]);
  m.format = 'h0e;
  one(m);
  random_frames(6, '{PACKED_FLOWS[0], PACKED_FLOWS[1], FLOW_B}, 6);
endtask

// Format byte and payload size of compressed flows whose mantissa width differs
// from the sample width, short and whole last blocks, and the data stored as sent
task automatic test_compressed_format();
  tb_msg m;
  int sizes[3] = '{21, 213, 28};  // 10, 52 and 12 samples per message

  foreach (PACKED_FLOWS[i]) begin
    if (flow_data_bytes(PACKED_FLOWS[i]) != sizes[i]) begin
      fail($sformatf("flow %0d: model gives %0d data bytes, expected %0d", PACKED_FLOWS[i],
                     flow_data_bytes(PACKED_FLOWS[i]), sizes[i]));
    end
    one(fresh(PACKED_FLOWS[i]));
  end

  foreach (PACKED_FLOWS[i]) begin
    int flow = PACKED_FLOWS[i];
    int width = flow_cfg[flow].width;
    int mantissa = flow_cfg[flow].mantissa;

    // Sample width in place of M
    m = fresh(flow);
    m.format = 'h80 | width;
    one(m);

    // Compressed flag clear
    m = fresh(flow);
    m.format = mantissa;
    one(m);

    // Bits 6:5 set
    m = fresh(flow);
    m.format = 'he0 | mantissa;
    one(m);

    // Size of the flow as if M were w, and one byte over
    m = fresh(flow);
    flow_cfg[flow].mantissa = WIDTH_W'(width);
    m.data_len = flow_data_bytes(flow);
    flow_cfg[flow].mantissa = WIDTH_W'(mantissa);
    one(m);
    m = fresh(flow);
    m.data_len = flow_data_bytes(flow) + 1;
    one(m);

    // Size of an uncompressed message
    m = fresh(flow);
    flow_cfg[flow].compressed = 1'b0;
    m.data_len = flow_data_bytes(flow);
    flow_cfg[flow].compressed = 1'b1;
    one(m);
  end

  // Uncompressed flow with a compressed format byte
  m = fresh(FLOW_B);
  m.format = 'h80 | int'(flow_cfg[FLOW_B].width);
  one(m);

  // Chains that mix good and bad compressed messages
  repeat (4) begin
    tb_frame fr = new();
    for (int i = 0; i < 6; i++) begin
      m = fresh(PACKED_FLOWS[$urandom_range(2)]);
      if ($urandom_range(3) == 0) m.format = int'(flow_cfg[m.flow].width) | 'h80;
      fr.msgs.push_back(m);
    end
    send(fr);
  end
  random_frames(8, '{PACKED_FLOWS[0], PACKED_FLOWS[1], PACKED_FLOWS[2], FLOW_A}, 6);
endtask

// Two frames of 64 messages back to back after a pause, the second one's commits
// wait for the first one's
task automatic test_latency();
  repeat (3) begin
    repeat (2) begin
      tb_frame fr = new();
      repeat (64) fr.msgs.push_back(fresh(SMALL_FLOWS[$urandom_range(4)]));
      send(fr);
    end
    wait_idle();
  end
  if (worst_latency > 200) fail("a frame took more than 200 cycles from tlast to its last commit");
endtask

task automatic test_clear();
  tb_frame fr;

  random_frames(3, '{FLOW_A, FLOW_B}, 4);
  wait_idle();

  // Reset in mid-frame, the rest of that frame is discarded
  fr = new();
  for (int i = 0; i < 20; i++) fr.msgs.push_back(fresh(FLOW_B));
  send(fr, 1'b0);
  wait (beats_accepted == 3);
  @(posedge clk);
  dl_clear <= 1'b1;
  model_clear();
  repeat (10) begin
    @(posedge clk);
    if (tready) fail("tready high during the downlink reset");
  end
  dl_clear <= 1'b0;
  slot_used.delete();
  random_frames(3, '{FLOW_A, FLOW_C}, 4);
  wait_idle();

  // Reset between frames with the next frame offered in the first cycle after it
  @(posedge clk);
  dl_clear <= 1'b1;
  model_clear();
  slot_used.delete();
  random_frames(2, '{FLOW_A, FLOW_D}, 4);
  repeat (5) @(posedge clk);
  dl_clear <= 1'b0;
  @(posedge clk);
  if (!(tvalid && tready)) fail("first beat after the downlink reset not taken");
  wait_idle();

  // Reset while a frame waits for its commits
  fr = new();
  for (int i = 0; i < 10; i++) fr.msgs.push_back(fresh(FLOW_C));
  send(fr, 1'b0);
  wait (commit_valid);
  @(posedge clk);
  dl_clear <= 1'b1;
  model_clear();
  repeat (3) @(posedge clk);
  clear_counts();
  dl_clear <= 1'b0;
  slot_used.delete();
  random_frames(3, '{FLOW_A, FLOW_B, FLOW_C}, 4);
endtask

task automatic test_reset();
  tb_frame fr;

  // The page buffer initializes after reset, tready stays low
  pb_busy <= 1'b1;
  random_frames(2, '{FLOW_A, FLOW_B}, 3);
  repeat (20) begin
    @(posedge clk);
    if (tready) fail("tready high while the page buffer is busy");
  end
  pb_busy <= 1'b0;
  wait_idle();

  // Reset in mid-frame
  fr = new();
  for (int i = 0; i < 20; i++) fr.msgs.push_back(fresh(FLOW_B));
  send(fr, 1'b0);
  wait (beats_accepted == 2);
  rst_n <= 1'b0;
  pb_busy <= 1'b1;
  mac_abort <= 1'b1;
  model_clear();
  repeat (3) @(posedge clk);
  clear_counts();
  rst_n <= 1'b1;
  mac_abort <= 1'b0;
  slot_used.delete();
  random_frames(2, '{FLOW_C, FLOW_D}, 4);
  repeat (8) @(posedge clk);
  pb_busy <= 1'b0;
  @(posedge clk);
  if (!(tvalid && tready)) fail("first beat after the page buffer is ready not taken");
endtask

// CONTROL-WORD MESSAGES
// Header values are those of a port with t bytes per word and S selected subchannels.
// The parser forwards them as received and leaves every check to the tunnel.
function automatic tb_msg cw_msg(int port, int t, int words);
  tb_msg m = new(port, $urandom_range(65535), 10, $urandom_range(149), 64 * $urandom_range(3));
  m.msg_type = 'h81;
  m.format = t;
  m.n_byte = 6;
  m.flow_byte = port;
  m.data_len = t * words;
  repeat (m.data_len) m.data.push_back(8'($urandom));
  m.payload = 8 + m.data_len;
  return m;
endfunction

function automatic tb_msg cw_random();
  int t = $urandom_range(16, 1);
  return cw_msg($urandom_range(3), t, $urandom_range((t > 1) ? 63 : 40));
endfunction

// Lockstep only holds while no control-word message is sent
task automatic tunnel_alone();
  lockstep = 1'b0;
  @(posedge clk);
endtask

task automatic test_cw_alone();
  int sizes[12] = '{1, 2, 4, 5, 8, 10, 16, 16, 16, 7, 3, 12};
  int words[12] = '{1, 63, 20, 31, 2, 4, 63, 1, 2, 13, 11, 0};
  tb_msg m;
  tunnel_alone();
  foreach (sizes[i]) one(cw_msg(i % 4, sizes[i], words[i]));

  // Payload of exactly the header, below it, and the flow byte and format as sent
  m = cw_msg(1, 4, 0);
  one(m);
  m = cw_msg(2, 4, 0);
  m.payload = 5;
  one(m);
  m = cw_msg(3, 4, 0);
  m.payload = 0;
  one(m);
  m = cw_msg(0, 8, 3);
  m.flow_byte = 'hc7;
  m.format = 'he8;
  m.n_byte = 2;
  one(m);

  // Revision check stays with the parser
  m = cw_msg(0, 2, 5);
  m.revision = 2;
  one(m);

  // Every offset within a beat
  for (int pad = 0; pad < 32; pad++) begin
    tb_frame fr = new();
    fr.msgs.push_back(cw_msg(pad % 4, 1, pad));
    fr.msgs.push_back(cw_msg((pad + 1) % 4, 5, (pad * 7) % 64));
    send(fr);
  end
endtask

task automatic test_cw_concat();
  tb_frame fr;
  tunnel_alone();

  // Before, between and after IQ messages
  fr = new();
  fr.msgs.push_back(cw_msg(0, 2, 10));
  fr.msgs.push_back(fresh(FLOW_A));
  fr.msgs.push_back(fresh(FLOW_B));
  send(fr);
  fr = new();
  fr.msgs.push_back(fresh(FLOW_C));
  fr.msgs.push_back(cw_msg(1, 16, 9));
  fr.msgs.push_back(fresh(FLOW_D));
  send(fr);
  fr = new();
  fr.msgs.push_back(fresh(FLOW_B));
  fr.msgs.push_back(fresh(FLOW_A));
  fr.msgs.push_back(cw_msg(2, 1, 63));
  send(fr);
  fr = new();
  for (int i = 0; i < 6; i++) fr.msgs.push_back(cw_msg(i % 4, 1 + i, 3 * i));
  fr.msgs.push_back(fresh(FLOW_D));
  send(fr);

  // Random chains of both kinds, then with the tunnel holding its ready low
  repeat (2) begin
    repeat (30) begin
      int bytes = 0;
      fr = new();
      repeat ($urandom_range(8, 1)) begin
        tb_msg m = chance(40) ? cw_random() : fresh(RATE_FLOWS[$urandom_range(3)]);
        if (m.msg_type == 'h80) fill_msg(m);
        if (bytes + 12 + m.data.size() + 3 > 1500) break;
        bytes += 12 + m.data.size() + 3;
        fr.msgs.push_back(m);
      end
      send(fr);
    end
    wait_idle();
    tn_stall_pct = 60;
  end
endtask

// Messages cut by the frame end, in every position of the last beat
task automatic test_cw_cut();
  tb_frame fr;
  tb_msg m;
  tunnel_alone();
  for (int cut = 0; cut < 40; cut++) begin
    fr = new();
    fr.msgs.push_back(fresh(FLOW_D));
    fr.msgs.push_back(cw_msg(cut % 4, 4, 20));
    fr.cut_to = 14 + 16 + 12 + 80 - cut;
    send(fr);
  end

  // Second header cut at every byte, straddling two beats
  for (int length = 29; length <= 41; length++) begin
    fr = new();
    fr.msgs.push_back(cw_msg(0, 4, 4));
    fr.msgs.push_back(cw_msg(1, 4, 20));
    fr.cut_to = 14 + length;
    send(fr);
  end

  // Payload size past the frame in the middle of a chain, and a long one
  fr = new();
  fr.msgs.push_back(cw_msg(0, 2, 4));
  m = cw_msg(1, 2, 4);
  m.payload = 300;
  fr.msgs.push_back(m);
  fr.msgs.push_back(fresh(FLOW_B));
  send(fr);
  fr = new();
  fr.msgs.push_back(fresh(FLOW_B));
  m = cw_msg(2, 16, 2);
  m.payload = 65535;
  fr.msgs.push_back(m);
  send(fr);
  fr = new();
  m = cw_msg(3, 16, 2);
  m.payload = 16400;
  fr.msgs.push_back(m);
  send(fr);

  // A complete message whose C bit promises one more, and one that ends the frame exactly
  fr = new();
  fr.msgs.push_back(cw_msg(0, 1, 7));
  fr.msgs[0].concat = 1;
  send(fr);
  fr = new();
  fr.msgs.push_back(cw_msg(0, 16, 2));
  fr.msgs.push_back(cw_msg(1, 16, 4));
  send(fr);
  one(fresh(FLOW_A));
endtask

// Bad, filtered, oversize and over-long chains
task automatic test_cw_frames();
  tb_frame fr;
  tunnel_alone();
  fr = new();
  fr.msgs.push_back(cw_msg(0, 4, 10));
  fr.msgs.push_back(fresh(FLOW_A));
  fr.bad = 1'b1;
  send(fr);
  fr = new();
  fr.msgs.push_back(cw_msg(1, 4, 10));
  fr.destination = 48'h02_00_00_00_00_02;
  send(fr);
  fr = new();
  fr.msgs.push_back(cw_msg(2, 4, 10));
  fr.ethertype = 16'h0800;
  send(fr);
  fr = new();
  fr.cut_to = 12;
  send(fr);
  wait_idle();

  // Over MAX_DATA_FIELD, the messages before the cut are forwarded and the frame is not good
  eth_cfg.max_data_field = 14'd300;
  for (int i = 0; i < 4; i++) begin
    fr = new();
    fr.msgs.push_back(cw_msg(0, 2, 5 + i));
    fr.msgs.push_back(cw_msg(1, 16, 10 + i));
    fr.msgs.push_back(cw_msg(2, 16, 8));
    send(fr);
  end
  wait_idle();
  eth_cfg.max_data_field = 14'd1500;

  // The 65th message is not forwarded
  fr = new();
  for (int i = 0; i < 66; i++) begin
    fr.msgs.push_back((i % 2 == 0) ? cw_msg(i % 4, 1, 1) : at(SMALL_FLOWS[0], i, 10, 5, i));
  end
  send(fr);

  // Another type register value
  wait_idle();
  eth_cfg.type_cw = 8'h93;
  fr = new();
  fr.msgs.push_back(cw_msg(0, 2, 3));
  fr.msgs[0].msg_type = 'h93;
  fr.msgs.push_back(cw_msg(1, 2, 3));
  send(fr);
endtask

task automatic test_cw_stress();
  tunnel_alone();
  gap_pct = 30;
  wr_stall_pct = 40;
  vq_stall_pct = 40;
  commit_stall_pct = 40;
  tn_stall_pct = 50;
  rsp_delay_max = 8;
  repeat (60) begin
    tb_frame fr = new();
    int bytes = 0;
    repeat ($urandom_range(10, 1)) begin
      int flows[4] = '{FLOW_A, FLOW_B, FLOW_C, FLOW_D};
      tb_msg m = chance(30) ? cw_random() : fresh(flows[$urandom_range(3)]);
      if (m.msg_type == 'h80) fill_msg(m);
      if (bytes + 12 + m.data.size() + 3 > 1500) break;
      bytes += 12 + m.data.size() + 3;
      fr.msgs.push_back(m);
    end
    if (chance(10)) fr.bad = 1'b1;
    if (chance(10)) fr.cut_to = 14 + $urandom_range(bytes + 20, 20);
    send(fr);
  end
endtask

// Downlink reset while a control-word message streams to a slow tunnel, and a frame
// offered in the first cycle after it
task automatic test_cw_clear();
  tb_frame fr;
  int beats_before;
  tunnel_alone();
  repeat (4) begin
    fr = new();
    fr.msgs.push_back(cw_random());
    fr.msgs.push_back(fresh(FLOW_B));
    send(fr);
  end
  wait_idle();

  tn_stall_pct = 80;
  fr = new();
  fr.msgs.push_back(fresh(FLOW_A));
  for (int i = 0; i < 4; i++) fr.msgs.push_back(cw_msg(i, 16, 20));
  beats_before = tn_beats_seen;
  send(fr, 1'b0);
  wait (tn_beats_seen >= beats_before + 3);
  @(posedge clk);
  dl_clear <= 1'b1;
  model_clear();

  // The outputs are registered, so they fall in the second cycle of the reset
  @(posedge clk);
  repeat (4) begin
    @(posedge clk);
    if (tn_valid || tn_frame_valid) fail("tunnel output raised during the downlink reset");
  end
  clear_counts();
  tn_expected = tn_got;
  tn_stall_pct = 20;
  slot_used.delete();
  fr = new();
  fr.msgs.push_back(cw_msg(3, 8, 30));
  fr.msgs.push_back(fresh(FLOW_C));
  send(fr);
  fr = new();
  fr.msgs.push_back(fresh(FLOW_D));
  fr.msgs.push_back(cw_msg(2, 2, 40));
  send(fr);
  repeat (2) @(posedge clk);
  dl_clear <= 1'b0;
  @(posedge clk);
  if (!(tvalid && tready)) fail("first beat after the downlink reset not taken");
endtask

// Without the tunnel a control-word message is of unknown type
task automatic test_cw_base();
  tb_frame fr;
  lockstep = 1'b0;
  use_base = 1'b1;
  @(posedge clk);
  one(cw_msg(0, 4, 10));
  fr = new();
  fr.msgs.push_back(fresh(FLOW_A));
  fr.msgs.push_back(cw_msg(1, 16, 63));
  fr.msgs.push_back(fresh(FLOW_B));
  send(fr);
  random_frames(10, '{FLOW_A, FLOW_B, FLOW_C, FLOW_D}, 6);
endtask

// The counts seen so far are dropped with the frame in flight
// Padding or excess messages after the last listed message, longer than the
// writer's beat queue
task automatic test_tail_padding();
  tb_frame fr;
  eth_cfg.max_data_field = 14'd9000;
  slot_used.delete();

  fr = new();
  fr.msgs.push_back(fresh(FLOW_A));
  fr.extra_pad = 1400;
  send(fr);

  fr = new();
  fr.msgs.push_back(fresh(FLOW_B));
  fr.msgs.push_back(fresh(FLOW_C));
  fr.extra_pad = 8000;
  send(fr);

  fr = new();
  for (int i = 0; i < 64; i++) fr.msgs.push_back(fresh(SMALL_FLOWS[i % 5]));
  fr.msgs.push_back(fresh(FLOW_E));
  fr.msgs.push_back(fresh(FLOW_E));
  send(fr);

  random_frames(10, '{FLOW_A, FLOW_B, FLOW_C, FLOW_D}, 6);
endtask

// LINE-RATE BACKLOG
// Frames arrive as from a 50 Gb/s wire. Each test prints the sustained rate and
// the largest backlog that the MAC holds, and checks it against the figure that
// the specification gives for the case.
longint rate_start;
longint rate_bytes;
int rate_frames;
int rate_messages;

task automatic rate_begin();
  line_rate = 1'b1;
  wire_free = real'(cycle) + 4.0;
  backlog_max = 0;
  rate_start = cycle;
  rate_bytes = 0;
  rate_frames = 0;
  rate_messages = 0;
endtask

task automatic rate_send(tb_frame fr);
  send(fr);
  rate_bytes += fr.bytes.size();
  rate_frames++;
  rate_messages += fr.msgs.size();
endtask

task automatic rate_end(string what, longint limit);
  longint took;
  wait_idle();
  took = last_activity - rate_start;
  $display("%s: %0d frames, %0d messages, %0d bytes in %0d cycles", what, rate_frames,
           rate_messages, rate_bytes, took);
  $display("%s: %.3f frames, %.3f messages and %.2f bytes per cycle, largest MAC backlog %0d bytes",
           what, real'(rate_frames) / real'(took), real'(rate_messages) / real'(took),
           real'(rate_bytes) / real'(took), backlog_max);
  if (backlog_max > limit) begin
    fail($sformatf("%s: backlog of %0d bytes, above %0d", what, backlog_max, limit));
  end
  line_rate = 1'b0;
endtask

// Every flow a 14-byte message: w 8, k 1, N 1
function automatic void small_flows_everywhere();
  for (int f = 0; f < NUM_FLOWS; f++) set_flow(f, f % 4, 8, 1, 0, 4, 0);
  slot_used.delete();
endfunction

function automatic tb_frame small_frame(int messages, int data_field);
  tb_frame fr = new();
  int used;
  repeat (messages) fr.msgs.push_back(fresh($urandom_range(NUM_FLOWS - 1)));
  used = 16 * messages - 2;
  fr.extra_pad = (data_field > used) ? data_field - used : 0;
  return fr;
endfunction

task automatic test_rate_min_frames();
  small_flows_everywhere();
  rate_begin();
  repeat (400) rate_send(small_frame(1, 0));
  rate_end("minimum frames of one message", RATE_MIN_FRAME_LIMIT);
  rate_begin();
  repeat (400) rate_send(small_frame(3, 0));
  rate_end("minimum frames of three messages", RATE_MIN_FRAME_LIMIT);
endtask

task automatic test_rate_short_messages();
  small_flows_everywhere();
  rate_begin();
  repeat (40) rate_send(small_frame(64, 1500));
  rate_end("1,500-byte frames of 64 shortest messages", RATE_SHORT_MSG_LIMIT);
endtask

// Every subchannel of four option-9 ports, t 16, one message a port, back to back
task automatic test_rate_cw();
  tunnel_alone();
  tn_pace = 1'b1;
  tn_word_bytes = 16;
  rate_begin();
  repeat (2) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      tb_frame fr = new();
      fr.msgs.push_back(cw_msg(port, 16, 63));
      rate_send(fr);
    end
  end
  rate_end("control-word messages of four ports", NOMINAL_BACKLOG_LIMIT);
  tn_pace = 1'b0;
endtask

// 64 flows of 180-bit containers and N 8 at 96 units, sent as 7 messages a frame
// from the start of every 8 BFs. Every 64 BFs each port also sends a control-word
// message of 32 subchannels at t 16 right behind the IQ frames.
task automatic test_rate_full_load();
  tunnel_alone();
  tn_pace = 1'b1;
  tn_word_bytes = 16;
  for (int f = 0; f < NUM_FLOWS; f++) set_flow(f, f / 16, 15, 6, 3, 180, 0);
  slot_used.delete();
  rate_begin();
  for (int period = 0; period < 16; period++) begin
    int order[$];
    while (cycle < rate_start + longint'(period) * 8 * BF_CYCLES) @(posedge clk);
    for (int f = 0; f < NUM_FLOWS; f++) order.push_back(f);
    order.shuffle();
    while (order.size() != 0) begin
      tb_frame fr = new();
      while (order.size() != 0 && fr.msgs.size() < 7) fr.msgs.push_back(fresh(order.pop_front()));
      rate_send(fr);
    end
    if (period % 8 == 0) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        tb_frame fr = new();
        fr.msgs.push_back(cw_msg(port, 16, 32));
        rate_send(fr);
      end
    end
  end
  rate_end("full IQ load with the tunnel", NOMINAL_BACKLOG_LIMIT);
  tn_pace = 1'b0;
endtask

// SUSTAINED LINE RATE
// A long run must leave no more backlog at its end than at its start. The largest
// backlog of the second half may exceed that of the first by one minimum frame on
// the wire, because the wire's frame starts fall at a different phase of the clock.
localparam longint RATE_GROWTH_SLACK = 84;

longint rate_first_half;

task automatic rate_split();
  rate_first_half = backlog_max;
  backlog_max = 0;
endtask

// A middle of zero means that the test has split the run itself
task automatic rate_halves_end(string what, real middle);
  if (middle > 0.0) begin
    while (real'(cycle) < middle) @(posedge clk);
    rate_split();
  end
  rate_end(what, NOMINAL_BACKLOG_LIMIT);
  $display("%s: largest backlog %0d bytes in the first half, %0d in the second", what,
           rate_first_half, backlog_max);
  if (rate_first_half > NOMINAL_BACKLOG_LIMIT) begin
    fail($sformatf("%s: backlog of %0d bytes in the first half, above %0d", what,
                   rate_first_half, NOMINAL_BACKLOG_LIMIT));
  end
  if (backlog_max > rate_first_half + RATE_GROWTH_SLACK) begin
    fail($sformatf("%s: backlog grew from %0d to %0d bytes", what, rate_first_half,
                   backlog_max));
  end
endtask

// Message i goes to flow i mod 64 at BF i / 64, so no slot repeats in 11,264 messages
function automatic tb_frame spread_frame(ref int index, input int messages);
  tb_frame fr = new();
  repeat (messages) begin
    int flow = index % NUM_FLOWS;
    int x = index / NUM_FLOWS;
    slot_used[flow * 256 + x] = 1'b1;
    fr.msgs.push_back(at(flow, next_seq[flow], 10, 5, x));
    next_seq[flow]++;
    index++;
  end
  return fr;
endfunction

task automatic sustained_min_frames(int frames, int messages);
  string what = $sformatf("%0d minimum frames of %0d messages", frames, messages);
  real middle = 0.0;
  int index = 0;
  small_flows_everywhere();
  rate_begin();
  for (int i = 0; i < frames; i++) begin
    if (i == frames / 2) middle = wire_free;
    rate_send(spread_frame(index, messages));
  end
  rate_halves_end(what, middle);
endtask

task automatic test_sustain_one();
  sustained_min_frames(10_000, 1);
endtask

// The slots of 64 flows at N 1 last for 3,754 frames of three messages
task automatic test_sustain_three();
  sustained_min_frames(3_700, 3);
endtask

// 16 flows at N 1, w 15, k 6 (23-byte messages), each message in its own frame,
// all 16 frames sent from the start of every BF in a random order (41 Gb/s)
task automatic test_sustain_flows16();
  for (int f = 0; f < 16; f++) set_flow(f, f % 4, 15, 6, 0, 23, 0);
  slot_used.delete();
  rate_begin();
  for (int bf = 0; bf < 176; bf++) begin
    int order[$];
    while (cycle < rate_start + longint'(bf) * BF_CYCLES) @(posedge clk);
    if (bf == 88) rate_split();
    for (int f = 0; f < 16; f++) order.push_back(f);
    order.shuffle();
    foreach (order[i]) begin
      tb_frame fr = new();
      fr.msgs.push_back(at(order[i], next_seq[order[i]], 10, 5, bf));
      next_seq[order[i]]++;
      slot_used[order[i] * 256 + bf] = 1'b1;
      rate_send(fr);
    end
  end
  rate_halves_end("16 flows, one message a frame", 0.0);
endtask

// FRAMES IN FLIGHT
// Each group below goes out back to back, so later frames reach the checks while
// earlier ones still wait for their commits.
function automatic tb_msg slot_msg(int flow, int seq, int x);
  slot_used[flow * 256 + x / flow_n(flow)] = 1'b1;
  return at(flow, seq, 10, 5, x);
endfunction

function automatic tb_frame frame_of(tb_msg first, int fillers = 0, bit bad = 1'b0);
  tb_frame fr = new();
  fr.msgs.push_back(first);
  repeat (fillers) fr.msgs.push_back(fresh(FLOW_D));
  fr.bad = bad;
  return fr;
endfunction

// A dropped frame leaves neither the window nor the valid bits behind it. The
// later frames are judged against A as it was before the dropped one, whose
// message would have moved it from 200 to 207 and taken their slot.
task automatic test_inflight_drop();
  one(slot_msg(FLOW_A, 200, 0));
  wait_idle();
  for (int round = 0; round < 4; round++) begin
    int x = 8 + 16 * round;
    send(frame_of(slot_msg(FLOW_A, 207, x), round, 1'b1));
    send(frame_of(slot_msg(FLOW_A, 194, x), round % 2));
    send(frame_of(slot_msg(FLOW_A, 195, x + 4)));
    send(frame_of(fresh(FLOW_B)));
    wait_idle();
  end

  // Two good frames between the dropped one and the frame that reuses its slot
  send(frame_of(slot_msg(FLOW_A, 201, 200), 2, 1'b1));
  send(frame_of(fresh(FLOW_D)));
  send(frame_of(fresh(FLOW_B)));
  send(frame_of(slot_msg(FLOW_A, 196, 200)));
  wait_idle();

  // A chain overrun in a frame between two frames of the same flow
  begin
    tb_frame fr = new();
    tb_msg m;
    send(frame_of(slot_msg(FLOW_A, 197, 208)));
    fr.msgs.push_back(slot_msg(FLOW_A, 198, 212));
    m = slot_msg(FLOW_A, 199, 216);
    m.payload = 500;
    fr.msgs.push_back(m);
    fr.msgs.push_back(fresh(FLOW_D));
    send(fr);
    send(frame_of(slot_msg(FLOW_A, 199, 216)));
    send(frame_of(slot_msg(FLOW_A, 202, 212)));
  end
endtask

// The same flow and slot in frames one behind the other. Only the first frame
// that is kept writes the slot, the others are duplicates.
task automatic test_inflight_duplicate();
  int x;
  for (int slot = 0; slot < 4; slot++) slot_used[FLOW_D * 256 + slot] = 1'b1;

  // Kept first, then a duplicate in each of the next three frames
  x = 0;
  send(frame_of(slot_msg(FLOW_D, 0, x)));
  for (int i = 1; i < 4; i++) send(frame_of(slot_msg(FLOW_D, i, x), i - 1));

  // First dropped by tuser, so the second is kept
  x = 1;
  send(frame_of(slot_msg(FLOW_D, 4, x), 1, 1'b1));
  send(frame_of(slot_msg(FLOW_D, 5, x)));
  send(frame_of(slot_msg(FLOW_D, 6, x)));

  // First lost to a chain overrun, so the second is kept
  begin
    tb_frame fr = new();
    tb_msg m = slot_msg(FLOW_D, 7, 2);
    m.payload = 400;
    fr.msgs.push_back(fresh(FLOW_B));
    fr.msgs.push_back(m);
    send(fr);
    send(frame_of(slot_msg(FLOW_D, 8, 2)));
  end

  // First fails the window of A, so the second is kept
  wait_idle();
  send(frame_of(slot_msg(FLOW_A, 600, 40)));
  send(frame_of(slot_msg(FLOW_A, 700, 44)));
  send(frame_of(slot_msg(FLOW_A, 601, 44)));
  send(frame_of(slot_msg(FLOW_A, 602, 44)));

  // Duplicates of two flows crossing in three frames
  send(frame_of(slot_msg(FLOW_A, 603, 48), 0));
  begin
    tb_frame fr = new();
    fr.msgs.push_back(slot_msg(FLOW_D, 9, 3));
    fr.msgs.push_back(slot_msg(FLOW_A, 604, 48));
    send(fr);
    fr = new();
    fr.msgs.push_back(slot_msg(FLOW_A, 605, 52));
    fr.msgs.push_back(slot_msg(FLOW_D, 10, 3));
    send(fr);
  end
endtask

// Four window-only failures in a row restart the window, and only kept frames
// count towards the four
task automatic test_inflight_restart();
  one(slot_msg(FLOW_A, 400, 0));
  wait_idle();
  send(frame_of(slot_msg(FLOW_A, 500, 4)));
  send(frame_of(slot_msg(FLOW_A, 510, 8), 1));
  send(frame_of(slot_msg(FLOW_A, 520, 12)));
  send(frame_of(slot_msg(FLOW_A, 530, 16), 2));
  send(frame_of(slot_msg(FLOW_A, 531, 20)));
  send(frame_of(slot_msg(FLOW_A, 405, 24)));
  wait_idle();

  // A dropped frame between the failures
  send(frame_of(slot_msg(FLOW_A, 900, 28)));
  send(frame_of(slot_msg(FLOW_A, 910, 32), 0, 1'b1));
  send(frame_of(slot_msg(FLOW_A, 920, 36)));
  send(frame_of(slot_msg(FLOW_A, 930, 40)));
  send(frame_of(slot_msg(FLOW_A, 935, 44)));
  send(frame_of(slot_msg(FLOW_A, 936, 48)));
  send(frame_of(slot_msg(FLOW_A, 937, 52)));

  // A success between the failures starts the count again
  wait_idle();
  send(frame_of(slot_msg(FLOW_A, 1200, 56)));
  send(frame_of(slot_msg(FLOW_A, 1210, 60)));
  send(frame_of(slot_msg(FLOW_A, 938, 64)));
  send(frame_of(slot_msg(FLOW_A, 1220, 68)));
  send(frame_of(slot_msg(FLOW_A, 1230, 72)));
  send(frame_of(slot_msg(FLOW_A, 1240, 76)));
  send(frame_of(slot_msg(FLOW_A, 1250, 80)));
  send(frame_of(slot_msg(FLOW_A, 1251, 84)));
endtask

// A flow disabled and enabled again while its message waits for the decision of
// a long frame. The message is discarded without a count or commit, and the flow
// has no A afterwards, so a number far from the discarded one is accepted.
task automatic test_inflight_disable();
  tb_frame fr = new();
  tb_frame others = new();
  fr.msgs.push_back(slot_msg(FLOW_A, 300, 8));
  repeat (40) begin
    tb_msg filler = fresh(FLOW_D);
    fr.msgs.push_back(filler);
    others.msgs.push_back(filler);
  end
  build_frame(others);
  model_frame(others.bytes, 1'b0);
  send(fr, 1'b0);

  do @(posedge clk); while (!(vq_valid && vq_ready && (vq_flow == FLOW_W'(FLOW_A))));
  flow_cfg[FLOW_A].enable = 1'b0;
  repeat (4) @(posedge clk);
  flow_cfg[FLOW_A].enable = 1'b1;
  model_known[FLOW_A] = 1'b0;
  model_run[FLOW_A] = 0;
  wait_idle();

  one(slot_msg(FLOW_A, 5, 12));
  wait_idle();
endtask

// Renumberings that meet the messages of the port's flows anywhere from the flow
// lookup to the commit response, in three frames with messages of other ports.
// A message looked up in or before the cycle of the renumbering is dropped without
// a count unless its commit was taken earlier, and a commit taken in that cycle is
// answered as flushed. The round's messages pass under either numbering, and a
// frame after each round is judged under the new one. Every third round also
// renumbers port 2, as a resynchronization renumbers every port at once.
localparam int RENUMBER_DELAYS = 80;
localparam int RENUMBER_SLOTS = 40;

longint lookup_cycle[int];  // flow << 16 | sequence number
longint commit_take_cycle[int];  // flow * 256 + slot
bit busy_at_list[int];  // flow << 16 | sequence number, flow flushed as the message was listed

always @(posedge clk) begin
  if (rst_n && u_dut.u_check.advance_front && u_dut.u_check.s1_valid
      && !u_dut.u_check.s1.end_marker) begin
    lookup_cycle[(int'(u_dut.u_check.s1.header.flow_byte[FLOW_W-1:0]) << 16)
                 | int'(u_dut.u_check.s1.header.seq)] = cycle;
  end
  if (rst_n && u_dut.u_check.advance_front && u_dut.u_check.s4_valid
      && !u_dut.u_check.s4.end_marker) begin
    busy_at_list[(int'(u_dut.u_check.s4.header.flow_byte[FLOW_W-1:0]) << 16)
                 | int'(u_dut.u_check.s4.header.seq)] =
        flow_busy[u_dut.u_check.s4.header.flow_byte[FLOW_W-1:0]];
  end
  if (rst_n && commit_valid && commit_ready) begin
    commit_take_cycle[int'(commit.flow) * 256 + int'(commit.slot)] = cycle;
  end
end

// Second numbering: play position 16 BFs on, swept position in the same hyperframe
function automatic void set_numbering(int port, bit second);
  if (second) begin
    play_pos[port] = '{rfn: 8'd10, z: 8'd5, x: 8'd16};
    swept_pos[port] = '{rfn: 8'd10, z: 8'd5, x: 8'd13};
  end else begin
    play_pos[port] = '{rfn: 8'd10, z: 8'd5, x: 8'd0};
    swept_pos[port] = '{rfn: 8'd10, z: 8'd4, x: 8'd254};
  end
endfunction

// Slots from x = 16 on pass under both numberings
function automatic tb_msg round_msg(int flow, int index);
  tb_msg m = at(flow, next_seq[flow], 10, 5, 16 + index * flow_n(flow));
  next_seq[flow]++;
  return m;
endfunction

// Judges a round's frames once the renumbering in cycle renumbered is known. The
// messages looked up after it are judged behind the port's flush, and those
// listed while their flow was still busy are never committed.
function automatic void judge_round(tb_frame frames[3], logic [NUM_PORTS-1:0] ports,
                                    longint renumbered);
  bit flushed = 1'b0;
  foreach (frames[i]) begin
    tb_frame part = new();
    foreach (frames[i].msgs[j]) begin
      tb_msg m = frames[i].msgs[j];
      int key = (m.flow << 16) | m.seq;
      int slot_key = m.flow * 256 + m.x / flow_n(m.flow);
      bit moved = ports[flow_cfg[m.flow].port];
      longint lookup = lookup_cycle.exists(key) ? lookup_cycle[key] : -1;
      longint taken = commit_take_cycle.exists(slot_key) ? commit_take_cycle[slot_key] : -1;
      if (lookup < 0) begin
        fail($sformatf("flow %0d sequence %0d never reached the flow lookup", m.flow, m.seq));
        continue;
      end
      if (!flushed && lookup > renumbered) begin
        if (part.msgs.size() != 0) begin
          build_frame(part);
          model_frame(part.bytes, 1'b0);
          part = new();
        end
        model_renumber(ports);
        flushed = 1'b1;
      end
      if (moved && lookup <= renumbered) begin
        if (taken > renumbered) begin
          fail($sformatf("flow %0d slot %0d looked up in cycle %0d committed in cycle %0d, after the renumbering in cycle %0d",
                         m.flow, m.x / flow_n(m.flow), lookup, taken, renumbered));
        end
        if (taken < 0 || taken > renumbered) continue;
      end
      if (moved && taken >= renumbered && taken < renumbered + FLUSH_CYCLES) begin
        forced_result[commits_predicted + part.msgs.size()] = COMMIT_FLUSHED;
      end
      if (busy_at_list.exists(key) && busy_at_list[key]) model_withheld[key] = 1'b1;
      part.msgs.push_back(m);
    end
    if (part.msgs.size() != 0) begin
      build_frame(part);
      model_frame(part.bytes, 1'b0);
    end
  end
  if (!flushed) model_renumber(ports);
endfunction

task automatic test_inflight_renumber();
  bit second[NUM_PORTS];
  for (int round = 0; round < 2 * RENUMBER_DELAYS; round++) begin
    int delay = round % RENUMBER_DELAYS;
    int index = round % RENUMBER_SLOTS;
    logic [NUM_PORTS-1:0] ports = (round % 3 == 2) ? 4'b0110 : 4'b0010;
    tb_frame frames[3];
    tb_frame after = new();
    longint renumbered;

    // Backpressure on the page buffer in the second pass
    if (round == RENUMBER_DELAYS) begin
      commit_stall_pct = 50;
      wr_stall_pct = 20;
      vq_stall_pct = 20;
      rsp_delay_max = 6;
    end

    foreach (frames[i]) frames[i] = new();
    frames[0].msgs.push_back(round_msg(FLOW_B, index));
    frames[0].msgs.push_back(fresh(30));
    frames[0].msgs.push_back(round_msg(31, index));
    frames[1].msgs.push_back(fresh(63));
    frames[1].msgs.push_back(round_msg(44, index));
    frames[1].msgs.push_back(round_msg(51, index));
    frames[2].msgs.push_back(round_msg(50, index));
    frames[2].msgs.push_back(fresh(52));
    lookup_cycle.delete();
    commit_take_cycle.delete();
    foreach (frames[i]) send(frames[i], 1'b0);

    repeat (delay) @(posedge clk);
    @(negedge clk);
    renumber = ports;
    @(posedge clk);
    renumbered = cycle;
    @(negedge clk);
    renumber = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ports[p]) begin
        second[p] = !second[p];
        set_numbering(p, second[p]);
      end
    end
    wait_idle();
    judge_round(frames, ports, renumbered);

    // Late under the second numbering, accepted under the first
    after.msgs.push_back(at(FLOW_B, next_seq[FLOW_B], 10, 5, 8));
    next_seq[FLOW_B]++;
    after.msgs.push_back(at(50, next_seq[50], 10, 5, 8));
    next_seq[50]++;
    if (ports[2]) begin
      after.msgs.push_back(at(51, next_seq[51], 10, 5, 8));
      next_seq[51]++;
    end
    after.msgs.push_back(fresh(53));
    send(after);
    wait_idle();
  end
endtask

// FLUSHES OF ONE FLOW AT A TIME
// The page buffer flushes the flows of restarted ports one at a time, and a
// flow commits again as soon as its own flush has ended, whatever the other
// flows of its port are doing. A message listed while its own flow is still
// busy is never committed.
localparam int LONG_WALK = 1_502;  // map region of 1,500 entries
localparam int PORT_WALK = 800;

function automatic tb_msg next_msg(int flow, int rfn, int z, int x);
  tb_msg m = at(flow, next_seq[flow], rfn, z, x);
  next_seq[flow]++;
  return m;
endfunction

// Send a message that must be listed while its flow is busy and never commit
task automatic send_withheld(tb_msg m);
  model_withheld[(m.flow << 16) | m.seq] = 1'b1;
  one(m);
endtask

function automatic void check_listed_busy(tb_msg m, bit busy);
  int key = (m.flow << 16) | m.seq;
  if (!busy_at_list.exists(key)) begin
    fail($sformatf("flow %0d sequence %0d never listed", m.flow, m.seq));
  end else if (busy_at_list[key] != busy) begin
    fail($sformatf("flow %0d sequence %0d listed with its flow %s, the test needs it %s",
                   m.flow, m.seq, busy_at_list[key] ? "busy" : "free",
                   busy ? "busy" : "free"));
  end
endfunction

// Port 0 is renumbered while flow 40 has the longest walk. Once flow 3 is free,
// three frames of flow 3 for BFs 16 to 32 ahead of the new play position are
// accepted. A message of flow 40 sent meanwhile is not committed, and its slot
// is accepted after flow 40's own flush.
task automatic test_flush_beside();
  tb_msg early_msgs[$];
  tb_msg held;
  tb_msg again;
  flush_in_order = 1'b1;
  flush_walk[FLOW_E] = LONG_WALK;
  one(slot_msg(FLOW_A, next_seq[FLOW_A], 48));
  next_seq[FLOW_A]++;
  wait_idle();

  @(negedge clk);
  renumber = 4'b0001;
  @(negedge clk);
  renumber = '0;
  set_numbering(0, 1'b1);
  model_renumber(4'b0001);
  while (flow_busy[FLOW_A] || flush_until[FLOW_A] == 0) @(posedge clk);
  if (!flow_busy[FLOW_E]) fail("flow 40 left its flush before the test could use it");

  for (int i = 0; i < 3; i++) begin
    early_msgs.push_back(next_msg(FLOW_A, 10, 5, 32 + 8 * i));
    one(early_msgs[i]);
  end
  held = next_msg(FLOW_E, 10, 5, 48);
  send_withheld(held);
  one(fresh(FLOW_B));
  wait_idle();
  foreach (early_msgs[i]) check_listed_busy(early_msgs[i], 1'b0);
  check_listed_busy(held, 1'b1);

  while (flow_busy[FLOW_E]) @(posedge clk);
  again = next_msg(FLOW_E, 10, 5, 48);
  one(again);
  one(next_msg(FLOW_A, 10, 5, 56));
  wait_idle();
  check_listed_busy(again, 1'b0);
endtask

// Every port is enabled before the first lock, and long walks of flows 20
// (port 2) and 44 (port 1) keep flow 63 (port 0) waiting. After the lock, flow
// 3 of port 0 and flow 10 of port 1 are accepted although their ports still
// have a flow in its flush, and flow 63 commits only after its own.
task automatic test_flush_before_lock();
  tb_msg early_msgs[$];
  tb_msg held;
  tb_msg again;
  reset_unnumbered(4'b1111);
  flush_in_order = 1'b1;
  flush_walk[FLOW_C] = PORT_WALK;
  flush_walk[PACKED_FLOWS[0]] = PORT_WALK;

  @(negedge clk);
  renumber = 4'b1111;
  @(negedge clk);
  renumber = '0;
  model_renumber(4'b1111);
  repeat (20) @(posedge clk);

  // First lock
  numbering_on = '1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    while (first_start_cycle[p] < 0) @(posedge clk);
  end
  @(negedge clk);
  for (int p = 0; p < NUM_PORTS; p++) begin
    play_pos[p] = FIRST_PLAY_POS;
    model_unnumbered[p] = 1'b0;
  end
  if (flow_busy[FLOW_A] || flow_busy[FLOW_B] || !flow_busy[FLOW_D]) begin
    fail("the flushes are not where the test needs them at the first lock");
  end

  for (int i = 0; i < 3; i++) begin
    early_msgs.push_back(next_msg(FLOW_A, 0, 0, 20 + 8 * i));
    one(early_msgs[i]);
  end
  early_msgs.push_back(next_msg(FLOW_B, 0, 0, 30));
  one(early_msgs[3]);
  held = next_msg(FLOW_D, 0, 0, 40);
  send_withheld(held);
  wait_idle();
  foreach (early_msgs[i]) check_listed_busy(early_msgs[i], 1'b0);
  check_listed_busy(held, 1'b1);

  while (flow_busy != '0) @(posedge clk);
  again = next_msg(FLOW_D, 0, 0, 40);
  one(again);
  wait_idle();
  check_listed_busy(again, 1'b0);
endtask

// Window failures that are also duplicates or late count SEQUENCE and leave the
// run as it is, in a frame behind the one that commits the slot and in the same
// frame as a window-only failure for the slot.
task automatic test_window_order();
  tb_frame fr = new();
  one(slot_msg(FLOW_A, 100, 16));
  wait_idle();
  send(frame_of(slot_msg(FLOW_A, 101, 20)));
  send(frame_of(at(FLOW_A, 300, 10, 5, 20)));
  send(frame_of(at(FLOW_A, 310, 10, 4, 100)));
  fr.msgs.push_back(slot_msg(FLOW_A, 500, 44));
  fr.msgs.push_back(at(FLOW_A, 501, 10, 5, 44));
  send(fr);
  send(frame_of(slot_msg(FLOW_A, 510, 24)));
  send(frame_of(slot_msg(FLOW_A, 520, 28)));
  send(frame_of(slot_msg(FLOW_A, 530, 32)));
  send(frame_of(slot_msg(FLOW_A, 531, 36)));
endtask

// A commit that comes back late between window failures leaves the run, so the
// failure after it is the fourth and restarts the window.
task automatic test_window_late_commit();
  one(slot_msg(FLOW_A, 1000, 0));
  wait_idle();
  send(frame_of(slot_msg(FLOW_A, 0, 4)));
  send(frame_of(slot_msg(FLOW_A, 1, 8)));
  send(frame_of(slot_msg(FLOW_A, 2, 12)));
  forced_result[commits_predicted] = COMMIT_LATE;
  send(frame_of(slot_msg(FLOW_A, 998, 16)));
  send(frame_of(slot_msg(FLOW_A, 3, 20)));
  send(frame_of(slot_msg(FLOW_A, 4, 24)));
  wait_idle();

  // The same with the late commit in the frame of the last failure
  send(frame_of(slot_msg(FLOW_A, 2000, 28)));
  send(frame_of(slot_msg(FLOW_A, 2010, 32)));
  begin
    tb_frame fr = new();
    fr.msgs.push_back(slot_msg(FLOW_A, 2020, 36));
    forced_result[commits_predicted] = COMMIT_LATE;
    fr.msgs.push_back(slot_msg(FLOW_A, 5, 40));
    fr.msgs.push_back(slot_msg(FLOW_A, 2030, 44));
    send(fr);
  end
  send(frame_of(slot_msg(FLOW_A, 2031, 48)));
endtask

// Frames that keep no message (the first message overruns the frame) and frames
// dropped by tuser, among back-to-back minimum frames. Each is skipped in one
// cycle, counted once, and the stream keeps the line rate.
task automatic test_keep_zero();
  string what = "minimum frames with frames that keep nothing";
  int index = 0;
  small_flows_everywhere();
  rate_begin();
  for (int i = 0; i < 600; i++) begin
    if (i % 6 == 2) begin
      tb_frame fr = new();
      tb_msg m = fresh(NUM_FLOWS - 1 - (i % 8));
      m.payload = 300;
      fr.msgs.push_back(m);
      rate_send(fr);
    end else if (i % 12 == 5) begin
      tb_frame fr = spread_frame(index, 1);
      fr.bad = 1'b1;
      rate_send(fr);
    end else begin
      rate_send(spread_frame(index, 1));
    end
  end
  rate_end(what, NOMINAL_BACKLOG_LIMIT);
endtask

// PAYLOAD SIZES OUTSIDE THE DATA COUNT
// A payload size below 8, sent as its 4 + size bytes only, to two enabled flows and
// a disabled one. The good messages behind it must be written and committed.
task automatic test_short_payload();
  int targets[3] = '{FLOW_B, RATE_FLOWS[1], 5};
  tb_frame fr;
  tb_msg m;

  for (int pass = 0; pass < 2; pass++) begin
    for (int size = 0; size < 8; size++) begin
      foreach (targets[t]) begin
        fr = new();
        repeat ((size + t + pass) % 3) fr.msgs.push_back(fresh(FLOW_D));
        m = at(targets[t], 500 + size, 10, 5, 0);
        m.payload = size;
        m.sent_bytes = 4 + size;
        fr.msgs.push_back(m);
        fr.msgs.push_back(fresh(FLOW_B));
        fr.msgs.push_back(fresh(RATE_FLOWS[size % 4]));
        send(fr);
      end

      // Last in the frame, before the padding
      fr = new();
      fr.msgs.push_back(fresh(FLOW_B));
      m = at(targets[size % 3], 600 + size, 10, 5, 0);
      m.payload = size;
      m.sent_bytes = 4 + size;
      fr.msgs.push_back(m);
      send(fr);

      // Last in the frame, whose data field ends before byte 12 of the message
      fr = new();
      fr.msgs.push_back(fresh(RATE_FLOWS[0]));
      fr.msgs.push_back(fresh(RATE_FLOWS[2]));
      m = at(targets[(size + 1) % 3], 700 + size, 10, 5, 0);
      m.payload = size;
      m.sent_bytes = 4 + size;
      fr.msgs.push_back(m);
      send(fr);
    end
    wait_idle();
    gap_pct = 20;
    wr_stall_pct = 40;
    commit_stall_pct = 30;
  end
  random_frames(6, '{FLOW_A, FLOW_B, FLOW_C, FLOW_D}, 6);
endtask

// Payload sizes of 16,384 and more in frames of 1,200 to 4,000 bytes. Such a message
// always runs past the frame, while 4 plus the size's bits 13:0 would end inside it,
// at its end or beyond it.
function automatic tb_frame long_frame(int high, int place, bit control);
  tb_frame fr = new();
  tb_msg m;
  int field = 4 * $urandom_range(996, 297);
  int offset = 32 + 16;
  int low_end[7] = '{offset + 24, field - 500, field - 40, field, field + 24, offset + 4,
                     offset + 11};
  int low = low_end[place] - offset - 4;
  int data_len = field - offset - 12;

  fr.msgs.push_back(fresh(RATE_FLOWS[place % 4]));
  fr.msgs.push_back(fresh(FLOW_B));
  if (control) begin
    m = cw_msg(high, 1, data_len);
  end else begin
    m = at(FLOW_E, 0, 10, 5, 0);
    m.data_len = data_len;
  end
  m.payload = 16384 * high + low;
  m.concat = place % 2;
  fr.msgs.push_back(m);
  return fr;
endfunction

task automatic test_long_payload();
  eth_cfg.max_data_field = 14'd9000;
  for (int high = 1; high < 4; high++) begin
    for (int place = 0; place < 7; place++) begin
      send(long_frame(high, place, 1'b0));
      one(fresh(FLOW_D));
    end
  end
  wait_idle();

  // The same behind a stalling page buffer, then control-word messages
  gap_pct = 20;
  wr_stall_pct = 40;
  for (int place = 0; place < 7; place++) send(long_frame(1 + place % 3, place, 1'b0));
  random_frames(6, '{FLOW_A, FLOW_B, FLOW_C, FLOW_D}, 6);
  wait_idle();
  tunnel_alone();
  for (int place = 0; place < 7; place++) begin
    send(long_frame(1 + place % 3, place, 1'b1));
    one(fresh(FLOW_D));
  end
endtask

// A payload size of 8 or less on the last message, whose 12 header bytes begin in
// one beat and run past the frame end in the next. A good message and a message of
// a disabled flow put the header at data byte 32i + 24 or 32i + 28. Below 8 the
// frame carries 4 + size bytes of the message, at 8 it is cut inside the header.
function automatic tb_frame header_cut_frame(int target, int size, int pad, int lead, int place);
  tb_frame fr = new();
  tb_msg m;
  tb_msg filler;
  if (target < 0) begin
    m = cw_msg(size % 4, 4, 0);
    m.seq = 800 + size;
  end else begin
    m = at(target, 800 + size, 10, 5, 0);
  end
  m.payload = size;
  m.sent_bytes = (size < 8) ? 4 + size : 9 + pad;
  filler = at(5, 0, 10, 5, 0);
  filler.format = 'h08;
  filler.n_byte = 0;
  filler.data_len = place - (12 + flow_data_bytes(lead) + 3) / 4 * 4 - 12;
  fr.msgs.push_back(fresh(lead));
  fr.msgs.push_back(filler);
  fr.msgs.push_back(m);
  if (size < 8) fr.extra_pad = pad;
  return fr;
endfunction

task automatic test_short_payload_cut();
  int targets[4] = '{FLOW_B, RATE_FLOWS[1], 5, -1};  // -1 for a control-word message
  int leads[5] = '{FLOW_D, FLOW_B, RATE_FLOWS[0], RATE_FLOWS[2], FLOW_A};
  int places[5] = '{60, 88, 92, 120, 124};
  int count = 0;

  foreach (targets[t]) begin
    if (targets[t] < 0) tunnel_alone();
    for (int pass = 0; pass < 2; pass++) begin
      gap_pct = pass ? 20 : 0;
      wr_stall_pct = pass ? 40 : 0;
      tn_stall_pct = pass ? 30 : 0;
      for (int size = 0; size <= 8; size++) begin
        for (int pad = 0; pad <= 2; pad += 2) begin
          send(header_cut_frame(targets[t], size, pad, leads[count % 5],
                                places[(count / 5 + size) % 5]));
          count++;
          one(fresh(leads[(count + 2) % 5]));
        end
      end
      wait_idle();
    end
  end
  random_frames(6, '{FLOW_A, FLOW_B, FLOW_C, FLOW_D}, 6);
endtask

// MESSAGES BEFORE A PORT'S NUMBERING
// The play position of a port keeps its reset value until the port's numbering
// starts its first BF, so a message for a BF just past it would pass the window.
localparam hfh_bf_pos_t RESET_POS = '{rfn: 8'd0, z: 8'd0, x: 8'd0};
localparam hfh_bf_pos_t FIRST_PLAY_POS = '{rfn: 8'd0, z: 8'd0, x: 8'd4};
localparam int FIRST_START_ROUNDS = 13;

longint first_start_cycle[NUM_PORTS];

always @(posedge clk) begin
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!rst_n) first_start_cycle[p] = -1;
    else if (port_time[p].bf_start && first_start_cycle[p] < 0) first_start_cycle[p] = cycle;
  end
end

// Reset with the numbering of the given ports stopped and every position at
// its reset value
task automatic reset_unnumbered(logic [NUM_PORTS-1:0] ports);
  wait_idle();
  rst_n <= 1'b0;
  pb_busy <= 1'b1;
  numbering_on <= ~ports;
  model_clear();
  slot_used.delete();
  for (int p = 0; p < NUM_PORTS; p++) begin
    model_unnumbered[p] = ports[p];
    play_pos[p] = RESET_POS;
    swept_pos[p] = RESET_POS;
  end
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  repeat (8) @(posedge clk);
  pb_busy <= 1'b0;
endtask

function automatic tb_msg first_frame_msg(int flow, int x);
  tb_msg m = at(flow, next_seq[flow], 0, 0, x);
  next_seq[flow]++;
  return m;
endfunction

// Ports 0 and 2 not numbered, 1 and 3 numbered, all at the reset play
// position. Only the numbered ports' flows are accepted, and port 2's from its
// first BF start on.
task automatic test_numbering_static();
  tb_frame fr = new();
  reset_unnumbered(4'b0101);
  fr.msgs.push_back(first_frame_msg(FLOW_A, 8));
  fr.msgs.push_back(first_frame_msg(FLOW_B, 8));
  fr.msgs.push_back(first_frame_msg(FLOW_C, 16));
  fr.msgs.push_back(first_frame_msg(RATE_FLOWS[3], 3));
  send(fr);
  one(first_frame_msg(FLOW_A, 0));
  one(first_frame_msg(51, 200));
  random_first_frames(20);
  wait_idle();

  // Port 2 starts its numbering, port 0 stays without
  @(negedge clk);
  bf_start_now[2] = 1'b1;
  @(negedge clk);
  bf_start_now[2] = 1'b0;
  play_pos[2] = FIRST_PLAY_POS;
  model_unnumbered[2] = 1'b0;
  random_first_frames(20);
endtask

// Frames of one to four messages of any port, for BFs just past the reset
// play position
task automatic random_first_frames(int count);
  int flows[$] = '{FLOW_A, FLOW_B, FLOW_C, 30, 31, 32, 33, 50, 51, 52, 53};
  repeat (count) begin
    tb_frame fr = new();
    int msgs = $urandom_range(4, 1);
    for (int i = 0; i < msgs; i++) begin
      int flow = flows[$urandom_range(flows.size() - 1)];
      int n = flow_n(flow);
      int x = $urandom_range(120 / n) * n;
      if (slot_used.exists(flow * 256 + x / n)) continue;
      slot_used[flow * 256 + x / n] = 1'b1;
      fr.msgs.push_back(first_frame_msg(flow, x));
    end
    if (fr.msgs.size() != 0) send(fr);
  end
endtask

// The first BF start of port 0 meets messages between the flow lookup and the
// commit, after a different number of lookups in each round. A message looked
// up in the cycle of the start or before it is late, and one looked up after
// it is judged against the new play position, which is set in the cycle after
// the start as the playout sets it. Slot 0 is late under the new position.
task automatic test_numbering_first_start();
  for (int round = 0; round < FIRST_START_ROUNDS; round++) begin
    tb_frame frames[$];
    tb_msg firsts[$];  // the message of port 0 in each frame
    reset_unnumbered(4'b0001);
    lookup_cycle.delete();
    commit_take_cycle.delete();
    commit_stall_pct = (round % 2 == 1) ? 40 : 0;
    for (int i = 0; i < 12; i++) begin
      tb_frame fr = new();
      fr.msgs.push_back(first_frame_msg(FLOW_A, 4 * ((i + round) % 12)));
      if (i % 3 == 1) fr.msgs.push_back(first_frame_msg(FLOW_B, 8 + i));
      send(fr, 1'b0);
      frames.push_back(fr);
      firsts.push_back(fr.msgs[0]);
    end
    while (lookup_cycle.size() < round) @(posedge clk);
    @(negedge clk);
    bf_start_now[0] = 1'b1;
    @(negedge clk);
    bf_start_now[0] = 1'b0;
    play_pos[0] = FIRST_PLAY_POS;
    wait_idle();

    foreach (frames[i]) begin
      tb_msg m = firsts[i];
      int key = (m.flow << 16) | m.seq;
      int slot_key = m.flow * 256 + m.x / flow_n(m.flow);
      if (!lookup_cycle.exists(key)) begin
        fail($sformatf("flow %0d sequence %0d never reached the flow lookup", m.flow, m.seq));
        continue;
      end
      model_unnumbered[0] = (lookup_cycle[key] <= first_start_cycle[0]);
      if (model_unnumbered[0] && commit_take_cycle.exists(slot_key)) begin
        fail($sformatf("flow %0d slot %0d looked up in cycle %0d committed, before the first BF start in cycle %0d",
                       m.flow, m.x / flow_n(m.flow), lookup_cycle[key], first_start_cycle[0]));
      end
      model_frame(frames[i].bytes, 1'b0);
    end
    model_unnumbered[0] = 1'b0;
    $display("round %0d: first BF start of port 0 in cycle %0d", round, first_start_cycle[0]);
  end
  commit_stall_pct = 0;
endtask

function automatic void clear_counts();
  for (int id = 0; id < NUM_FLOW_CNT; id++) begin
    for (int f = 0; f < NUM_FLOWS; f++) begin
      exp_flow_cnt[id][f] = got_flow_cnt[id][f];
    end
  end
  for (int id = 0; id < NUM_GLOBAL_CNT; id++) exp_global_cnt[id] = got_global_cnt[id];
  exp_commits = got_commits;
endfunction

task automatic run_test(string name);
  case (name)
    "single": test_single();
    "concat": test_concat();
    "checks": test_checks();
    "overrun": test_overrun();
    "excess": test_excess();
    "frames": test_frames();
    "window": test_window();
    "limits": test_limits();
    "pool": test_pool();
    "commit_result": test_commit_result();
    "stress": test_stress();
    "small": test_small();
    "event_throttle": test_event_throttle();
    "rate": test_rate();
    "adjacent": test_adjacent();
    "compressed": test_compressed();
    "compressed_format": test_compressed_format();
    "latency": test_latency();
    "clear": test_clear();
    "reset": test_reset();
    "cw_alone": test_cw_alone();
    "cw_concat": test_cw_concat();
    "cw_cut": test_cw_cut();
    "cw_frames": test_cw_frames();
    "cw_stress": test_cw_stress();
    "cw_clear": test_cw_clear();
    "cw_base": test_cw_base();
    "tail_padding": test_tail_padding();
    "rate_min_frames": test_rate_min_frames();
    "rate_short_messages": test_rate_short_messages();
    "rate_cw": test_rate_cw();
    "rate_full_load": test_rate_full_load();
    "sustain_one": test_sustain_one();
    "sustain_three": test_sustain_three();
    "sustain_flows16": test_sustain_flows16();
    "inflight_drop": test_inflight_drop();
    "inflight_duplicate": test_inflight_duplicate();
    "inflight_restart": test_inflight_restart();
    "inflight_disable": test_inflight_disable();
    "inflight_renumber": test_inflight_renumber();
    "flush_beside": test_flush_beside();
    "flush_before_lock": test_flush_before_lock();
    "window_order": test_window_order();
    "window_late_commit": test_window_late_commit();
    "keep_zero": test_keep_zero();
    "short_payload": test_short_payload();
    "long_payload": test_long_payload();
    "short_payload_cut": test_short_payload_cut();
    "numbering_static": test_numbering_static();
    "numbering_first_start": test_numbering_first_start();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
