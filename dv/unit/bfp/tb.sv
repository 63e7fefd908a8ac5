module tb;
  import hfh_pkg::*;

  localparam int unsigned SAMPLE_W = 20;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned COUNT_W = SAMPLES_W + NLOG_W + 1;
  localparam int unsigned BLOCK_SAMPLES = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // COMPRESSOR
  logic                dm_bfp_valid;
  logic                bfp_dm_ready;
  logic [SAMPLE_W-1:0] dm_bfp_i;
  logic [SAMPLE_W-1:0] dm_bfp_q;
  logic                dm_bfp_last;
  logic [ WIDTH_W-1:0] dm_bfp_width;
  logic [ WIDTH_W-1:0] dm_bfp_mantissa;
  logic                bfp_pk_valid;
  logic                pk_bfp_ready;
  logic [  WORD_W-1:0] bfp_pk_data;
  logic [         3:0] bfp_pk_bytes;
  logic                bfp_pk_last;

  hfh_bfp_compress u_compress (
      .clk            (clk),
      .rst_n          (rst_n),
      .dm_bfp_valid   (dm_bfp_valid),
      .bfp_dm_ready   (bfp_dm_ready),
      .dm_bfp_i       (dm_bfp_i),
      .dm_bfp_q       (dm_bfp_q),
      .dm_bfp_last    (dm_bfp_last),
      .dm_bfp_width   (dm_bfp_width),
      .dm_bfp_mantissa(dm_bfp_mantissa),
      .bfp_pk_valid   (bfp_pk_valid),
      .pk_bfp_ready   (pk_bfp_ready),
      .bfp_pk_data    (bfp_pk_data),
      .bfp_pk_bytes   (bfp_pk_bytes),
      .bfp_pk_last    (bfp_pk_last)
  );

  // DECOMPRESSOR
  logic                pl_bfp_valid;
  logic                bfp_pl_ready;
  logic [  WORD_W-1:0] pl_bfp_data;
  logic                pl_bfp_last;
  logic [ WIDTH_W-1:0] pl_bfp_width;
  logic [ WIDTH_W-1:0] pl_bfp_mantissa;
  logic [ COUNT_W-1:0] pl_bfp_samples;
  logic                bfp_pl_sample_valid;
  logic                pl_bfp_sample_ready;
  logic [SAMPLE_W-1:0] bfp_pl_i;
  logic [SAMPLE_W-1:0] bfp_pl_q;
  logic                bfp_pl_sample_last;

  hfh_bfp_decompress u_decompress (
      .clk                (clk),
      .rst_n              (rst_n),
      .pl_bfp_valid       (pl_bfp_valid),
      .bfp_pl_ready       (bfp_pl_ready),
      .pl_bfp_data        (pl_bfp_data),
      .pl_bfp_last        (pl_bfp_last),
      .pl_bfp_width       (pl_bfp_width),
      .pl_bfp_mantissa    (pl_bfp_mantissa),
      .pl_bfp_samples     (pl_bfp_samples),
      .bfp_pl_sample_valid(bfp_pl_sample_valid),
      .pl_bfp_sample_ready(pl_bfp_sample_ready),
      .bfp_pl_i           (bfp_pl_i),
      .bfp_pl_q           (bfp_pl_q),
      .bfp_pl_sample_last (bfp_pl_sample_last)
  );

  // MESSAGES
  typedef int int_q_t[$];
  typedef byte unsigned byte_q_t[$];

  typedef struct {
    int_q_t  i;
    int_q_t  q;
    int      width;
    int      mantissa;
    byte_q_t bytes;     // model compressed data
    int_q_t  out_i;     // model round trip
    int_q_t  out_q;
  } msg_t;

  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint      cycle = 0;
  longint      watchdog_limit = 200_000;
  bit          in_reset = 1'b1;
  bit          chain = 1'b0;  // decompressor fed from the compressor output

  int unsigned in_valid_pct = 100;
  int unsigned out_ready_pct = 100;
  int unsigned word_valid_pct = 100;
  int unsigned sample_ready_pct = 100;

  msg_t        comp_feed_q                                                  [ $];
  msg_t        comp_expect_q                                                [ $];
  msg_t        decomp_feed_q                                                [ $];
  msg_t        decomp_expect_q                                              [ $];
  int_q_t      result_i;  // round trip in chain mode
  int_q_t      result_q;
  int unsigned comp_pos = 0;
  int unsigned decomp_pos = 0;
  int unsigned sample_pos = 0;
  byte_q_t     comp_seen;
  int unsigned comp_done = 0;
  int unsigned decomp_done = 0;
  int unsigned blocks_seen                                                  [16];

  // RATE
  longint      comp_in_first = -1;
  longint      comp_in_last = 0;
  longint      comp_in_count = 0;
  longint      decomp_out_first = -1;
  longint      decomp_out_last = 0;
  longint      decomp_out_count = 0;

  always @(posedge clk) begin
    if (!in_reset && dm_bfp_valid && bfp_dm_ready) begin
      if (comp_in_first < 0) comp_in_first = cycle;
      comp_in_last = cycle;
      comp_in_count++;
    end
    if (!in_reset && bfp_pl_sample_valid && pl_bfp_sample_ready) begin
      if (decomp_out_first < 0) decomp_out_first = cycle;
      decomp_out_last = cycle;
      decomp_out_count++;
    end
  end

  function automatic void check_rate(string name, longint count, longint first, longint last,
                                     real floor);
    real rate = real'(count) / real'(last - first + 1);
    $display("%s: %0d samples in %0d cycles, %.3f per cycle", name, count, last - first + 1, rate);
    if (rate < floor) begin
      $display("%s: below %.2f samples per cycle", name, floor);
      errors++;
    end
  endfunction

  // REFERENCE MODEL
  function automatic int round_shift(int value, int exponent);
    int magnitude;
    if (exponent == 0) return value;
    magnitude = (value < 0) ? -value : value;
    magnitude = (magnitude + (1 << (exponent - 1))) >> exponent;
    return (value < 0) ? -magnitude : magnitude;
  endfunction

  function automatic int clamp(int value, int bits);
    int high = (1 << (bits - 1)) - 1;
    int low = -(1 << (bits - 1));
    return (value > high) ? high : (value < low) ? low : value;
  endfunction

  function automatic void model(ref msg_t msg);
    int count = msg.i.size();
    msg.bytes.delete();
    msg.out_i.delete();
    msg.out_q.delete();
    for (int first = 0; first < count; first += BLOCK_SAMPLES) begin
      int last = (first + BLOCK_SAMPLES < count) ? first + BLOCK_SAMPLES : count;
      int exponent;
      bit bits[$];
      bits.delete();
      exponent = 15;
      for (int e = 0; e < 16; e++) begin
        bit fits;
        fits = 1'b1;
        for (int s = first; s < last; s++) begin
          if (clamp(round_shift(msg.i[s], e), msg.mantissa) != round_shift(msg.i[s], e)) fits = 0;
          if (clamp(round_shift(msg.q[s], e), msg.mantissa) != round_shift(msg.q[s], e)) fits = 0;
        end
        if (fits) begin
          exponent = e;
          break;
        end
      end
      blocks_seen[exponent]++;
      for (int b = 0; b < 8; b++) bits.push_back(b < 4 ? exponent[b] : 1'b0);
      for (int s = first; s < last; s++) begin
        int mant_i = clamp(round_shift(msg.i[s], exponent), msg.mantissa);
        int mant_q = clamp(round_shift(msg.q[s], exponent), msg.mantissa);
        for (int b = 0; b < msg.mantissa; b++) begin
          bits.push_back(mant_i[b]);
          bits.push_back(mant_q[b]);
        end
        msg.out_i.push_back(clamp(mant_i * (1 << exponent), msg.width));
        msg.out_q.push_back(clamp(mant_q * (1 << exponent), msg.width));
      end
      while (bits.size() % 8 != 0) bits.push_back(1'b0);
      for (int k = 0; k < bits.size(); k += 8) begin
        byte unsigned octet = 0;
        for (int b = 0; b < 8; b++) octet[b] = bits[k+b];
        msg.bytes.push_back(octet);
      end
    end
  endfunction

  // STIMULUS
  function automatic int edge_value(int width, int mantissa);
    int exponent = $urandom_range(1, 12);
    int base = (1 << (mantissa - 1 + exponent)) - (1 << (exponent - 1));
    int value;
    case ($urandom_range(
        0, 7
    ))
      0: value = (1 << (width - 1)) - 1;
      1: value = -(1 << (width - 1));
      2: value = 0;
      3: value = -1;
      4: value = base + $urandom_range(0, 2) - 1;
      5: value = -base + $urandom_range(0, 2) - 1;
      6:
      value = -(1 << (mantissa - 1 + exponent)) - (1 << (exponent - 1)) + $urandom_range(0, 2) - 1;
      default: value = ((1 << (mantissa - 1)) - 1) << (exponent - 1);
    endcase
    return clamp(value, width);
  endfunction

  function automatic int random_value(int bits, int width);
    int value = int'($urandom_range(0, (1 << bits) - 1)) - (1 << (bits - 1));
    return clamp(value, width);
  endfunction

  function automatic void add_message(int width, int mantissa, int count, int edge_pct);
    msg_t msg;
    msg.width = width;
    msg.mantissa = mantissa;
    for (int s = 0; s < count; s++) begin
      int bits;
      if ($urandom_range(0, 99) < edge_pct) begin
        msg.i.push_back(edge_value(width, mantissa));
        msg.q.push_back(edge_value(width, mantissa));
      end else begin
        bits = $urandom_range(1, width);
        msg.i.push_back(random_value(bits, width));
        msg.q.push_back(random_value($urandom_range(1, bits), width));
      end
    end
    model(msg);
    comp_feed_q.push_back(msg);
    comp_expect_q.push_back(msg);
    if (!chain) begin
      decomp_feed_q.push_back(msg);
      decomp_expect_q.push_back(msg);
    end
  endfunction

  function automatic int random_count();
    case ($urandom_range(
        0, 3
    ))
      0: return BLOCK_SAMPLES * $urandom_range(1, 8);
      1: return $urandom_range(1, 11);
      default: return $urandom_range(1, 150);
    endcase
  endfunction

  // COMPRESSOR DRIVER
  function automatic logic [SAMPLE_W-1:0] drive_value(int value, int width);
    logic [SAMPLE_W-1:0] noise = SAMPLE_W'($urandom);
    logic [SAMPLE_W-1:0] mask = ~({SAMPLE_W{1'b1}} << width);
    return (noise & ~mask) | (SAMPLE_W'(value) & mask);
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      dm_bfp_valid <= 1'b0;
    end else begin
      if (dm_bfp_valid && bfp_dm_ready) begin
        comp_pos++;
        if (comp_pos == comp_feed_q[0].i.size()) begin
          void'(comp_feed_q.pop_front());
          comp_pos = 0;
        end
      end
      if (comp_feed_q.size() != 0 && ((dm_bfp_valid && !bfp_dm_ready) || $urandom_range(
              0, 99
          ) < in_valid_pct)) begin
        dm_bfp_valid    <= 1'b1;
        dm_bfp_i        <= drive_value(comp_feed_q[0].i[comp_pos], comp_feed_q[0].width);
        dm_bfp_q        <= drive_value(comp_feed_q[0].q[comp_pos], comp_feed_q[0].width);
        dm_bfp_last     <= comp_pos + 1 == comp_feed_q[0].i.size();
        dm_bfp_width    <= WIDTH_W'(comp_feed_q[0].width);
        dm_bfp_mantissa <= WIDTH_W'(comp_feed_q[0].mantissa);
      end else begin
        dm_bfp_valid <= 1'b0;
        dm_bfp_i     <= 'x;
        dm_bfp_q     <= 'x;
      end
    end
  end

  // COMPRESSOR MONITOR
  always @(posedge clk) begin
    if (in_reset) begin
      pk_bfp_ready <= 1'b0;
    end else begin
      if (bfp_pk_valid && pk_bfp_ready) begin
        if (!bfp_pk_last && bfp_pk_bytes != 4'd8) begin
          $display("compress: word of %0d bytes before the last", bfp_pk_bytes);
          errors++;
        end
        for (int b = 0; b < int'(bfp_pk_bytes); b++) comp_seen.push_back(bfp_pk_data[8*b+:8]);
        if (bfp_pk_last) check_compressed();
      end
      pk_bfp_ready <= $urandom_range(0, 99) < out_ready_pct;
    end
  end

  function automatic void check_compressed();
    msg_t msg;
    if (comp_expect_q.size() == 0) begin
      $display("compress: unexpected message of %0d bytes", comp_seen.size());
      errors++;
      comp_seen.delete();
      return;
    end
    msg = comp_expect_q.pop_front();
    if (comp_seen != msg.bytes) begin
      $display("compress: message %0d (w %0d, M %0d, %0d samples) differs", comp_done, msg.width,
               msg.mantissa, msg.i.size());
      for (int b = 0; b < msg.bytes.size() || b < comp_seen.size(); b++) begin
        if (b >= comp_seen.size() || b >= msg.bytes.size() || comp_seen[b] != msg.bytes[b]) begin
          $display("  byte %0d expected %02x seen %02x", b,
                   b < msg.bytes.size() ? msg.bytes[b] : 8'hxx,
                   b < comp_seen.size() ? comp_seen[b] : 8'hxx);
          break;
        end
      end
      errors++;
    end
    if (chain) begin
      msg.bytes = comp_seen;
      decomp_feed_q.push_back(msg);
      decomp_expect_q.push_back(msg);
    end
    comp_seen.delete();
    comp_done++;
  endfunction

  // DECOMPRESSOR DRIVER
  // Bytes past the end of a message are filled with noise, which must be ignored.
  always @(posedge clk) begin
    if (in_reset) begin
      pl_bfp_valid <= 1'b0;
    end else begin
      if (pl_bfp_valid && bfp_pl_ready) begin
        decomp_pos += 8;
        if (decomp_pos >= decomp_feed_q[0].bytes.size()) begin
          void'(decomp_feed_q.pop_front());
          decomp_pos = 0;
        end
      end
      if (decomp_feed_q.size() != 0 && ((pl_bfp_valid && !bfp_pl_ready) || $urandom_range(
              0, 99
          ) < word_valid_pct)) begin
        logic [WORD_W-1:0] word;
        word = {$urandom, $urandom};
        for (int b = 0; b < 8; b++) begin
          if (decomp_pos + b < decomp_feed_q[0].bytes.size())
            word[8*b+:8] = decomp_feed_q[0].bytes[decomp_pos+b];
        end
        pl_bfp_valid    <= 1'b1;
        pl_bfp_data     <= word;
        pl_bfp_last     <= decomp_pos + 8 >= decomp_feed_q[0].bytes.size();
        pl_bfp_width    <= WIDTH_W'(decomp_feed_q[0].width);
        pl_bfp_mantissa <= WIDTH_W'(decomp_feed_q[0].mantissa);
        pl_bfp_samples  <= COUNT_W'(decomp_feed_q[0].i.size());
      end else begin
        pl_bfp_valid <= 1'b0;
        pl_bfp_data  <= 'x;
      end
    end
  end

  // DECOMPRESSOR MONITOR
  always @(posedge clk) begin
    if (in_reset) begin
      pl_bfp_sample_ready <= 1'b0;
    end else begin
      if (bfp_pl_sample_valid && pl_bfp_sample_ready) check_sample();
      pl_bfp_sample_ready <= $urandom_range(0, 99) < sample_ready_pct;
    end
  end

  function automatic void check_sample();
    int seen_i;
    int seen_q;
    bit last;
    if (decomp_expect_q.size() == 0) begin
      $display("decompress: unexpected sample");
      errors++;
      return;
    end
    seen_i = int'(signed'(bfp_pl_i));
    seen_q = int'(signed'(bfp_pl_q));
    last   = sample_pos + 1 == decomp_expect_q[0].out_i.size();
    if (seen_i != decomp_expect_q[0].out_i[sample_pos] || seen_q != decomp_expect_q[0].out_q[sample_pos]
        || bfp_pl_sample_last != last) begin
      if (errors < 10)
        $display(
            "decompress: message %0d sample %0d (w %0d, M %0d) expected %0d %0d%s seen %0d %0d%s",
            decomp_done,
            sample_pos,
            decomp_expect_q[0].width,
            decomp_expect_q[0].mantissa,
            decomp_expect_q[0].out_i[sample_pos],
            decomp_expect_q[0].out_q[sample_pos],
            last ? " last" : "",
            seen_i,
            seen_q,
            bfp_pl_sample_last ? " last" : ""
        );
      errors++;
    end
    if (chain) begin
      result_i.push_back(seen_i);
      result_q.push_back(seen_q);
    end
    sample_pos++;
    if (last) begin
      void'(decomp_expect_q.pop_front());
      sample_pos = 0;
      decomp_done++;
    end
  endfunction

  // RESET
  task automatic reset_dut(int cycles);
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (bfp_dm_ready || bfp_pl_ready || bfp_pk_valid || bfp_pl_sample_valid) begin
        $display("reset: a port is active while rst_n is low");
        errors++;
      end
    end
    drop_traffic();
    rst_n <= 1'b1;
    in_reset = 1'b0;
  endtask

  function automatic void drop_traffic();
    comp_feed_q.delete();
    comp_expect_q.delete();
    decomp_feed_q.delete();
    decomp_expect_q.delete();
    comp_seen.delete();
    comp_pos   = 0;
    decomp_pos = 0;
    sample_pos = 0;
  endfunction

  task automatic wait_drained(longint limit);
    longint start = cycle;
    while (comp_expect_q.size() != 0 || decomp_expect_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $display("drain: %0d compressed and %0d decompressed messages outstanding",
                 comp_expect_q.size(), decomp_expect_q.size());
        errors++;
        break;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("watchdog: no finish after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // EVM RUN
  task automatic run_file();
    string samples_name;
    string output_name;
    int    handle;
    int    width;
    int    mantissa;
    int    count;
    int    total;
    if (!$value$plusargs(
            "SAMPLES=%s", samples_name
        ) || !$value$plusargs(
            "OUTPUT=%s", output_name
        )) begin
      $display("evm: +SAMPLES and +OUTPUT are required");
      errors++;
      return;
    end
    handle = $fopen(samples_name, "r");
    if (handle == 0 || $fscanf(handle, "%d %d %d %d", width, mantissa, count, total) != 4) begin
      $display("evm: cannot read %s", samples_name);
      errors++;
      return;
    end
    for (int first = 0; first < total; first += count) begin
      msg_t msg;
      msg.width = width;
      msg.mantissa = mantissa;
      for (int s = 0; s < count; s++) begin
        int value_i;
        int value_q;
        void'($fscanf(handle, "%d %d", value_i, value_q));
        msg.i.push_back(value_i);
        msg.q.push_back(value_q);
      end
      model(msg);
      comp_feed_q.push_back(msg);
      comp_expect_q.push_back(msg);
    end
    $fclose(handle);
    watchdog_limit = 20 * longint'(total) + 10_000;
    wait_drained(20 * longint'(total));
    handle = $fopen(output_name, "w");
    foreach (result_i[k]) $fwrite(handle, "%0d %0d\n", result_i[k], result_q[k]);
    $fclose(handle);
    $display("evm: %0d samples through the compressor and decompressor", result_i.size());
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (blocks_seen[e]) blocks_seen[e] = 0;
    reset_dut(5);

    case (test_name)
      "basic": begin
        for (int k = 0; k < 40; k++) add_message(16, 9, random_count(), 0);
        wait_drained(50_000);
      end
      "sweep": begin
        in_valid_pct   = 80;
        word_valid_pct = 80;
        for (int width = 8; width <= 20; width++) begin
          for (int mantissa = 8; mantissa <= 16; mantissa++) begin
            add_message(width, mantissa, random_count(), 20);
          end
        end
        wait_drained(150_000);
      end
      "edges": begin
        for (int k = 0; k < 150; k++) begin
          add_message($urandom_range(8, 20), $urandom_range(8, 16), random_count(), 90);
        end
        wait_drained(150_000);
      end
      "backpressure": begin
        in_valid_pct = 60;
        out_ready_pct = 40;
        word_valid_pct = 50;
        sample_ready_pct = 35;
        for (int k = 0; k < 80; k++) begin
          add_message($urandom_range(8, 20), $urandom_range(8, 16), random_count(), 30);
        end
        wait_drained(150_000);
      end
      "chain": begin
        chain = 1'b1;
        out_ready_pct = 70;
        sample_ready_pct = 70;
        for (int k = 0; k < 60; k++) begin
          add_message($urandom_range(8, 20), $urandom_range(8, 16), random_count(), 30);
        end
        wait_drained(150_000);
      end
      "reset": begin
        for (int round = 0; round < 6; round++) begin
          in_valid_pct  = $urandom_range(50, 100);
          out_ready_pct = $urandom_range(30, 100);
          for (int k = 0; k < 12; k++) begin
            add_message($urandom_range(8, 20), $urandom_range(8, 16), random_count(), 20);
          end
          repeat ($urandom_range(20, 400)) @(posedge clk);
          reset_dut($urandom_range(1, 4));
        end
        for (int k = 0; k < 20; k++) begin
          add_message($urandom_range(8, 20), $urandom_range(8, 16), random_count(), 20);
        end
        wait_drained(50_000);
      end
      "rate": begin
        for (int k = 0; k < 24; k++) begin
          add_message(k % 2 == 0 ? 20 : 8, k % 2 == 0 ? 16 : 8, 600 + k, 0);
        end
        wait_drained(50_000);
        check_rate("compress", comp_in_count, comp_in_first, comp_in_last, 0.98);
        check_rate("decompress", decomp_out_count, decomp_out_first, decomp_out_last, 0.99);
      end
      "evm": begin
        chain = 1'b1;
        run_file();
      end
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    if (test_name != "evm") begin
      $write("block exponents:");
      foreach (blocks_seen[e]) $write(" %0d", blocks_seen[e]);
      $write("\n");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
