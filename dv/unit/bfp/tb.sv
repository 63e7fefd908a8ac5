module tb;
  import hfh_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // DUT SIGNALS
  logic                regs_ul_clear;
  logic                dm_cp_desc_valid;
  logic                cp_dm_desc_ready;
  hfh_ul_pick_t        dm_cp_desc;
  logic                dm_cp_data_valid;
  logic                cp_dm_data_ready;
  hfh_msg_beat_t       dm_cp_data;
  logic                cp_pk_desc_valid;
  logic                pk_cp_desc_ready;
  hfh_ul_pick_t        cp_pk_desc;
  logic                cp_pk_data_valid;
  logic                pk_cp_data_ready;
  hfh_msg_beat_t       cp_pk_data;
  logic          [5:0] cp_pk_held_beats;

  hfh_bfp_compress u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_ul_clear   (regs_ul_clear),
      .dm_cp_desc_valid(dm_cp_desc_valid),
      .cp_dm_desc_ready(cp_dm_desc_ready),
      .dm_cp_desc      (dm_cp_desc),
      .dm_cp_data_valid(dm_cp_data_valid),
      .cp_dm_data_ready(cp_dm_data_ready),
      .dm_cp_data      (dm_cp_data),
      .cp_pk_desc_valid(cp_pk_desc_valid),
      .pk_cp_desc_ready(pk_cp_desc_ready),
      .cp_pk_desc      (cp_pk_desc),
      .cp_pk_data_valid(cp_pk_data_valid),
      .pk_cp_data_ready(pk_cp_data_ready),
      .cp_pk_data      (cp_pk_data),
      .cp_pk_held_beats(cp_pk_held_beats)
  );

  // MESSAGES
  typedef byte unsigned byte_q_t[$];
  typedef int int_q_t[$];

  typedef struct {
    hfh_ul_pick_t desc;
    byte_q_t      in_bytes;
    byte_q_t      out_bytes;  // model output
  } msg_t;

  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint      cycle = 0;
  bit          in_reset = 1'b0;
  int unsigned desc_valid_pct = 100;
  int unsigned data_valid_pct = 100;
  int unsigned desc_ready_pct = 100;
  int unsigned data_ready_pct = 100;
  int unsigned edge_pct = 0;  // share of extreme sample values

  msg_t        desc_feed_q                                     [$];
  msg_t        data_feed_q                                     [$];
  msg_t        desc_expect_q                                   [$];
  msg_t        data_expect_q                                   [$];
  int unsigned data_pos = 0;
  byte_q_t     seen;
  int unsigned msgs_done = 0;
  int unsigned seq = 0;

  // RATE
  // The MAC drains at most 50 Gb/s, 18.7 bytes per cycle at 334.08 MHz
  localparam real LINE_BYTES = 50.0e9 / 8.0 / 334.08e6;
  longint in_first = -1;
  longint in_last = 0;
  longint in_beats = 0;
  longint out_beats = 0;

  always @(posedge clk) cycle++;

  // REFERENCE MODEL
  // Round to nearest with ties away from zero, of value / 2^exponent.
  function automatic longint round_shift(longint value, int exponent);
    longint magnitude;
    longint rounded;
    if (exponent == 0) return value;
    magnitude = (value < 0) ? -value : value;
    rounded   = (magnitude + (longint'(1) << (exponent - 1))) >>> exponent;
    return (value < 0) ? -rounded : rounded;
  endfunction

  function automatic bit fits(longint value, int bits);
    return value >= -(longint'(1) << (bits - 1)) && value < (longint'(1) << (bits - 1));
  endfunction

  // Bits LSB first into bytes, the last byte padded with zeros.
  function automatic void put_bits(ref byte_q_t bytes, ref int unsigned bit_pos,
                                   input longint value, input int bits);
    for (int b = 0; b < bits; b++) begin
      if (bit_pos % 8 == 0) bytes.push_back(8'h00);
      bytes[bit_pos/8] |= 8'(((value >> b) & 1) << (bit_pos % 8));
      bit_pos++;
    end
  endfunction

  // I and Q bits alternate from bit 0 up.
  function automatic void put_sample(ref byte_q_t bytes, ref int unsigned bit_pos, input longint i,
                                     input longint q, input int bits);
    for (int b = 0; b < bits; b++) begin
      put_bits(bytes, bit_pos, (i >> b) & 1, 1);
      put_bits(bytes, bit_pos, (q >> b) & 1, 1);
    end
  endfunction

  function automatic byte_q_t model_compress(int_q_t i, int_q_t q, int mantissa);
    byte_q_t out;
    for (int first = 0; first < i.size(); first += 12) begin
      int          count;
      int          exponent;
      byte_q_t     block;
      int unsigned bit_pos;
      count = (i.size() - first < 12) ? i.size() - first : 12;
      exponent = 0;
      for (int e = 0; e < 16; e++) begin
        bit ok;
        ok = 1'b1;
        for (int s = first; s < first + count; s++) begin
          ok &= fits(round_shift(i[s], e), mantissa) && fits(round_shift(q[s], e), mantissa);
        end
        if (ok) begin
          exponent = e;
          break;
        end
      end
      bit_pos = 0;
      put_bits(block, bit_pos, exponent, 8);
      for (int s = first; s < first + count; s++) begin
        put_sample(block, bit_pos, round_shift(i[s], exponent), round_shift(q[s], exponent),
                   mantissa);
      end
      out = {out, block};
    end
    return out;
  endfunction

  // Data bytes of a message as the message format gives them.
  function automatic int spec_bytes(bit compressed, int width, int mantissa, int samples);
    int rest;
    if (!compressed) return (2 * width * samples + 7) / 8;
    rest = samples % 12;
    return (samples / 12) * (1 + 3 * mantissa) + ((rest != 0) ? 1 + (2 * rest * mantissa + 7) / 8 : 0);
  endfunction

  // STIMULUS
  function automatic int edge_value(int width, int mantissa);
    int top;
    top = 1 << (width - 1);
    case ($urandom_range(
        7
    ))
      0: return -top;
      1: return top - 1;
      2: return -top + 1;
      3: return 0;
      4: return -1;
      // Just below a rounding carry into the next exponent
      5: return (1 << (width - 1)) - (1 << ((width > mantissa) ? width - mantissa - 1 : 0));
      6: return -(1 << $urandom_range(width - 2)) - $urandom_range(1);
      default: return (1 << ($urandom_range(width - 2))) - $urandom_range(1);
    endcase
  endfunction

  function automatic int random_value(int width, int mantissa);
    int top;
    top = 1 << (width - 1);
    if ($urandom_range(99) < edge_pct) return edge_value(width, mantissa);
    // Small blocks as well as full scale, so that every exponent is reached
    if ($urandom_range(3) == 0) return $signed($urandom_range(2 * top - 1)) - top;
    return ($signed($urandom_range(2 * top - 1)) - top) >>> $urandom_range(width - 1);
  endfunction

  function automatic void add_message(bit compressed, int width, int mantissa, int samples_k,
                                      int n_log2);
    int_q_t i;
    int_q_t q;
    int     total;
    int     block_value;
    int     block_mode;
    total = samples_k << n_log2;
    for (int s = 0; s < total; s++) begin
      // Some blocks hold one extreme value and zeros only, so that it alone sets the exponent
      if (s % 12 == 0) begin
        block_value = random_value(width, mantissa);
        block_mode  = (edge_pct != 0) ? $urandom_range(2) : 0;
      end
      case (block_mode)
        1: begin
          i.push_back(block_value);
          q.push_back(random_value(width, mantissa));
        end
        2: begin
          i.push_back(($urandom_range(1) == 0) ? block_value : 0);
          q.push_back(($urandom_range(1) == 0) ? block_value : 0);
        end
        default: begin
          i.push_back(random_value(width, mantissa));
          q.push_back(random_value(width, mantissa));
        end
      endcase
    end
    add_samples(compressed, width, mantissa, samples_k, n_log2, i, q);
  endfunction

  function automatic void add_samples(bit compressed, int width, int mantissa, int samples_k,
                                      int n_log2, int_q_t i, int_q_t q);
    msg_t        msg;
    int          total;
    int unsigned bit_pos;
    total   = samples_k << n_log2;
    bit_pos = 0;
    for (int s = 0; s < total; s++) put_sample(msg.in_bytes, bit_pos, i[s], q[s], width);
    msg.out_bytes = compressed ? model_compress(i, q, mantissa) : msg.in_bytes;
    msg.desc = '0;
    msg.desc.flow = FLOW_W'($urandom_range(63));
    msg.desc.seq = SEQ_W'(seq++);
    msg.desc.rfn = RFN_LOW_W'($urandom);
    msg.desc.z = Z_W'($urandom_range(149));
    msg.desc.x = X_W'($urandom);
    msg.desc.data_bytes = MSG_BYTE_W'(spec_bytes(compressed, width, mantissa, total));
    msg.desc.compressed = compressed;
    msg.desc.width = WIDTH_W'(width);
    msg.desc.mantissa = WIDTH_W'(mantissa);
    msg.desc.samples = SAMPLES_W'(samples_k);
    msg.desc.n_log2 = NLOG_W'(n_log2);
    if (msg.out_bytes.size() != int'(msg.desc.data_bytes)) begin
      $display("model: %0d bytes, the message format gives %0d", msg.out_bytes.size(),
               msg.desc.data_bytes);
      errors++;
    end
    desc_feed_q.push_back(msg);
    data_feed_q.push_back(msg);
    desc_expect_q.push_back(msg);
    data_expect_q.push_back(msg);
  endfunction

  function automatic void add_random(int compressed_pct, int max_k);
    int width;
    int mantissa;
    width = $urandom_range(8, 20);
    mantissa = $urandom_range(8, 16);
    add_message($urandom_range(99) < compressed_pct, width, mantissa, $urandom_range(1, max_k),
                $urandom_range(4));
  endfunction

  // One value alone in a block. Values where rounding to nearest needs one exponent step less
  // than truncation (-513 at M = 8), where it carries into the next step (2^(w-1) - 2^(w-M-1)),
  // the extremes of the w-bit range and ties.
  function automatic void add_directed();
    int values[$];
    int_q_t i;
    int_q_t q;
    for (int width = 8; width <= 20; width++) begin
      for (int mantissa = 8; mantissa <= 16; mantissa++) begin
        values = {-(1 << (width - 1)), (1 << (width - 1)) - 1, -1, 1, 0};
        for (int r = mantissa; r <= width - 2; r++) begin
          values.push_back(-(1 << r) - 1);
          values.push_back(-(1 << r) - (1 << (r - mantissa)));
          values.push_back((1 << (r + 1)) - (1 << (r - mantissa + 1)));
          values.push_back((1 << (r + 1)) - (1 << (r - mantissa + 1)) - 1);
          values.push_back((1 << r) + (1 << (r - mantissa)));
        end
        i.delete();
        q.delete();
        foreach (values[v]) begin
          for (int s = 0; s < 12; s++) begin
            i.push_back((s == 3) ? values[v] : 0);
            q.push_back((s == 7) ? -values[v] - ((v % 2 == 0) ? 1 : 0) : 0);
          end
          if (i.size() >= 240 || v == values.size() - 1) begin
            add_samples(1'b1, width, mantissa, i.size(), 0, i, q);
            i.delete();
            q.delete();
          end
        end
      end
    end
  endfunction

  // DESCRIPTOR DRIVER
  always @(posedge clk) begin
    if (in_reset) begin
      dm_cp_desc_valid <= 1'b0;
    end else begin
      if (dm_cp_desc_valid && cp_dm_desc_ready) void'(desc_feed_q.pop_front());
      if (desc_feed_q.size() != 0 && ((dm_cp_desc_valid && !cp_dm_desc_ready) || $urandom_range(
              99
          ) < desc_valid_pct)) begin
        dm_cp_desc_valid <= 1'b1;
        dm_cp_desc       <= desc_feed_q[0].desc;
      end else begin
        dm_cp_desc_valid <= 1'b0;
        dm_cp_desc       <= 'x;
      end
    end
  end

  // DATA DRIVER
  always @(posedge clk) begin
    if (in_reset) begin
      dm_cp_data_valid <= 1'b0;
    end else begin
      if (dm_cp_data_valid && cp_dm_data_ready) begin
        if (in_first < 0) in_first = cycle;
        in_last = cycle;
        in_beats++;
        data_pos += ROW_BYTES;
        if (data_pos >= data_feed_q[0].in_bytes.size()) begin
          void'(data_feed_q.pop_front());
          data_pos = 0;
        end
      end
      if (data_feed_q.size() != 0 && ((dm_cp_data_valid && !cp_dm_data_ready) || $urandom_range(
              99
          ) < data_valid_pct)) begin
        hfh_msg_beat_t beat;
        int            left;
        left = data_feed_q[0].in_bytes.size() - data_pos;
        beat.data = '0;
        beat.nbytes = (left > ROW_BYTES) ? 6'd32 : 6'(left);
        beat.last = left <= ROW_BYTES;
        for (int b = 0; b < int'(beat.nbytes); b++) begin
          beat.data[8*b+:8] = data_feed_q[0].in_bytes[data_pos+b];
        end
        // Bytes past nbytes carry noise, which the compressor must ignore
        for (int b = int'(beat.nbytes); b < ROW_BYTES; b++)
        beat.data[8*b+:8] = 8'(data_pos + 7 * b + 1);
        dm_cp_data_valid <= 1'b1;
        dm_cp_data       <= beat;
      end else begin
        dm_cp_data_valid <= 1'b0;
        dm_cp_data       <= 'x;
      end
    end
  end

  // MONITORS
  always @(posedge clk) begin
    if (in_reset) begin
      pk_cp_desc_ready <= 1'b0;
      pk_cp_data_ready <= 1'b0;
    end else begin
      if (cp_pk_desc_valid && pk_cp_desc_ready) check_desc();
      if (cp_pk_data_valid && pk_cp_data_ready) begin
        out_beats++;
        if (!cp_pk_data.last && cp_pk_data.nbytes != 6'd32) begin
          $display("data: beat of %0d bytes before the last", cp_pk_data.nbytes);
          errors++;
        end
        for (int b = 0; b < int'(cp_pk_data.nbytes); b++) seen.push_back(cp_pk_data.data[8*b+:8]);
        if (cp_pk_data.last) check_data();
      end
      pk_cp_desc_ready <= $urandom_range(99) < desc_ready_pct;
      pk_cp_data_ready <= $urandom_range(99) < data_ready_pct;
    end
  end

  function automatic void check_desc();
    if (desc_expect_q.size() == 0) begin
      $display("desc: unexpected descriptor, seq %0d", cp_pk_desc.seq);
      errors++;
      return;
    end
    if (cp_pk_desc != desc_expect_q[0].desc) begin
      $display("desc: seq %0d out, seq %0d expected, or a field changed", cp_pk_desc.seq,
               desc_expect_q[0].desc.seq);
      errors++;
    end
    void'(desc_expect_q.pop_front());
  endfunction

  function automatic void check_data();
    msg_t msg;
    if (data_expect_q.size() == 0) begin
      $display("data: unexpected message of %0d bytes", seen.size());
      errors++;
      seen.delete();
      return;
    end
    msg = data_expect_q.pop_front();
    if (seen != msg.out_bytes) begin
      int shown;
      shown = 0;
      $display(
          "data: message seq %0d (compressed %0b, w %0d, M %0d, k %0d, N %0d) differs, %0d bytes out, %0d expected",
          msg.desc.seq, msg.desc.compressed, msg.desc.width, msg.desc.mantissa, msg.desc.samples,
          1 << msg.desc.n_log2, seen.size(), msg.out_bytes.size());
      for (int b = 0; b < seen.size() && b < msg.out_bytes.size() && shown < 4; b++) begin
        if (seen[b] != msg.out_bytes[b]) begin
          $display("  byte %0d: %02x, expected %02x", b, seen[b], msg.out_bytes[b]);
          shown++;
        end
      end
      errors++;
    end
    seen.delete();
    msgs_done++;
  endfunction

  // CONTROL
  task automatic drop_traffic();
    desc_feed_q.delete();
    data_feed_q.delete();
    desc_expect_q.delete();
    data_expect_q.delete();
    seen.delete();
    data_pos = 0;
  endtask

  task automatic reset_dut(int cycles);
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (cp_dm_desc_ready || cp_dm_data_ready || cp_pk_desc_valid || cp_pk_data_valid) begin
        $display("reset: a port is active while rst_n is low");
        errors++;
      end
    end
    drop_traffic();
    rst_n <= 1'b1;
    in_reset = 1'b0;
  endtask

  // A clear drops every message in flight, as the demapper and packetizer do at the same time.
  task automatic clear_dut(int cycles);
    in_reset = 1'b1;
    regs_ul_clear <= 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      if (cp_dm_desc_ready || cp_dm_data_ready) begin
        $display("clear: an input is ready during the clear");
        errors++;
      end
    end
    drop_traffic();
    regs_ul_clear <= 1'b0;
    @(posedge clk);
    in_reset = 1'b0;
  endtask

  task automatic wait_drained(longint limit);
    longint start;
    start = cycle;
    while (desc_expect_q.size() != 0 || data_expect_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $display("drain: %0d descriptors and %0d messages outstanding", desc_expect_q.size(),
                 data_expect_q.size());
        errors++;
        return;
      end
    end
  endtask

  task automatic run_mid_message_break(bit use_reset, int count);
    for (int round = 0; round < count; round++) begin
      for (int m = 0; m < 6; m++) add_random(70, 40);
      repeat ($urandom_range(5, 120)) @(posedge clk);
      if (use_reset) reset_dut($urandom_range(1, 4));
      else clear_dut($urandom_range(1, 4));
      // Traffic straight after the break, from the first cycle
      for (int m = 0; m < 4; m++) add_random(70, 40);
      wait_drained(50_000);
    end
  endtask

  // Throughput with the sources always valid and the sink always ready. The input must keep
  // up with the line, the input beats that 18.7 output bytes per cycle take, or with one beat
  // per cycle where the line would need more than the demapper gives.
  task automatic run_rate(int width, int mantissa);
    longint cycles;
    longint bound;
    longint in_bytes;
    longint out_bytes;
    real    need;
    in_bytes  = 0;
    out_bytes = 0;
    for (int m = 0; m < 24; m++) begin
      add_message(1'b1, width, mantissa, 60, 4);
      in_bytes += desc_feed_q[m].in_bytes.size();
      out_bytes += desc_feed_q[m].out_bytes.size();
    end
    need = LINE_BYTES * real'(in_bytes) / real'(out_bytes) / real'(ROW_BYTES);
    if (need > 1.0) need = 1.0;
    in_first  = -1;
    in_beats  = 0;
    out_beats = 0;
    wait_drained(100_000);
    cycles = in_last - in_first + 1;
    bound  = longint'($ceil(real'(in_beats) / need)) + 8;
    $display(
        "rate: w %0d, M %0d: %0d input beats in %0d cycles (%.3f per cycle, line needs %.3f), %0d output beats",
        width, mantissa, in_beats, cycles, real'(in_beats) / real'(cycles), need, out_beats);
    $display("METRIC bfp_rate_w%0d_m%0d=%.4f", width, mantissa, real'(in_beats) / real'(cycles));
    if (cycles > bound) begin
      $display("rate: %0d cycles, at most %0d allowed", cycles, bound);
      errors++;
    end
  endtask

  // HELD BEATS
  // After the input stops, often inside a message, the beats that still come out never
  // exceed the count the compressor gave in the cycle after its last input beat. The count
  // is zero once drained.
  int unsigned held_checks = 0;
  int unsigned held_slack_max = 0;

  task automatic check_held(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned held;
      longint      out_before;
      for (int m = 0; m < 4; m++) add_random(75, 40);
      repeat ($urandom_range(10, 200)) @(posedge clk);
      data_valid_pct = 0;
      @(posedge clk);
      while (dm_cp_data_valid) @(posedge clk);
      @(posedge clk);
      held = cp_pk_held_beats;
      out_before = out_beats;
      repeat (300) @(posedge clk);
      if (out_beats - out_before > held) begin
        $display("held: %0d beats out after the input stopped, the compressor gave %0d",
                 out_beats - out_before, held);
        errors++;
      end
      if (held - (out_beats - out_before) > held_slack_max)
        held_slack_max = held - (out_beats - out_before);
      held_checks++;
      data_valid_pct = 100;
      wait_drained(100_000);
      repeat (3) @(posedge clk);
      if (cp_pk_held_beats != 0) begin
        $display("held: %0d beats given once drained", cp_pk_held_beats);
        errors++;
      end
    end
    $display("held: %0d checks, the count exceeded the beats out by at most %0d", held_checks,
             held_slack_max);
  endtask

  initial begin
    rst_n = 1'b0;
    in_reset = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    regs_ul_clear = 1'b0;
    dm_cp_desc_valid = 1'b0;
    dm_cp_data_valid = 1'b0;
    pk_cp_desc_ready = 1'b0;
    pk_cp_data_ready = 1'b0;
    #3;
    reset_dut(3);

    case (test_name)
      "basic": begin
        add_message(1'b1, 16, 9, 12, 0);
        add_message(1'b1, 16, 9, 13, 0);
        add_message(1'b1, 8, 8, 7, 1);
        add_message(1'b0, 12, 8, 5, 2);
        add_message(1'b1, 20, 16, 1, 0);
        for (int m = 0; m < 40; m++) add_random(80, 64);
        wait_drained(100_000);
      end
      // Every w with every M, k from 1 to 30 so that short last blocks of every length occur
      "sweep": begin
        for (int width = 8; width <= 20; width++) begin
          for (int mantissa = 8; mantissa <= 16; mantissa++) begin
            add_message(1'b1, width, mantissa, $urandom_range(1, 30), $urandom_range(4));
          end
          wait_drained(100_000);
        end
      end
      "edges": begin
        add_directed();
        edge_pct = 60;
        for (int width = 8; width <= 20; width++) begin
          for (int mantissa = 8; mantissa <= 16; mantissa++) begin
            add_message(1'b1, width, mantissa, $urandom_range(1, 24), $urandom_range(2));
          end
        end
        wait_drained(200_000);
      end
      "backpressure": begin
        desc_valid_pct = 40;
        data_valid_pct = 60;
        desc_ready_pct = 30;
        data_ready_pct = 45;
        for (int m = 0; m < 120; m++) add_random(70, 48);
        wait_drained(400_000);
      end
      "mixed": begin
        data_ready_pct = 80;
        for (int m = 0; m < 150; m++) add_random(50, 24);
        wait_drained(400_000);
      end
      // Messages of one to six samples, so that many are in flight at once
      "tiny": begin
        data_ready_pct = 60;
        desc_ready_pct = 50;
        for (int m = 0; m < 300; m++) begin
          add_message($urandom_range(1), $urandom_range(8, 20), $urandom_range(8, 16),
                      $urandom_range(1, 3), $urandom_range(1));
        end
        wait_drained(400_000);
      end
      "reset": begin
        data_valid_pct = 80;
        data_ready_pct = 70;
        run_mid_message_break(1'b1, 12);
      end
      "clear": begin
        data_valid_pct = 80;
        data_ready_pct = 70;
        run_mid_message_break(1'b0, 12);
      end
      // Every legal w and M: w of 9 to 20, M of 8 to w - 1
      "rate_sweep": begin
        for (int width = 9; width <= 20; width++) begin
          for (int mantissa = 8; mantissa < width && mantissa <= 16; mantissa++) begin
            run_rate(width, mantissa);
          end
        end
      end
      // M = w - 1, the largest output for each w
      "rate_top": begin
        for (int width = 9; width <= 17; width++) run_rate(width, width - 1);
      end
      "rate_w9m8":   run_rate(9, 8);
      "rate_w20m8":  run_rate(20, 8);
      "rate_w20m16": run_rate(20, 16);
      "held": begin
        data_ready_pct = 70;
        check_held(40);
      end
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    $display("%0d messages checked", msgs_done);
    if (msgs_done == 0) errors++;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #4_000_000;
    $display("watchdog: simulation time limit");
    $display("TEST FAILED");
    $finish;
  end

endmodule
