module tb;
  import hfh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 12_000_000;
  localparam int unsigned SETTLE = 40;  // cycles a port may take to realign

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT SIGNALS
  logic                            rf_start = 1'b0;
  logic [RFN_W-1:0]                rf_rfn = '0;
  hfh_port_cfg_t  [NUM_PORTS-1:0]  port_cfg = '0;
  hfh_time_t                       local_time;
  hfh_port_time_t [NUM_PORTS-1:0]  port_time;
  logic           [NUM_PORTS-1:0]  renumber;
  hfh_global_evt_t                 evt;

  hfh_timing dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .tu_hfh_rf_start  (rf_start),
    .tu_hfh_rfn       (rf_rfn),
    .regs_port_cfg    (port_cfg),
    .tim_local_time   (local_time),
    .tim_tx_port_time (port_time),
    .tim_tx_renumber  (renumber),
    .tim_regs_evt     (evt)
  );

  // TEST STATE
  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // MODEL
  bit          locked = 1'b0;
  int unsigned model_rfn;
  int unsigned model_pos;          // cycles since the local radio frame start
  int unsigned resyncs = 0;
  int unsigned resync_events = 0;
  int          settle_until [NUM_PORTS];
  int unsigned renumbers [NUM_PORTS];
  int unsigned bf_starts [NUM_PORTS];
  int          last_start [NUM_PORTS];
  int unsigned withheld [NUM_PORTS];  // starts inside the beats of the BF under way
  int unsigned held_renumbers [NUM_PORTS];  // first starts after a jump that are withheld
  int          last_renumber [NUM_PORTS];
  bit          after_renumber [NUM_PORTS];
  longint      renumber_bf [NUM_PORTS];  // BF given with the last renumbering
  bit          started [NUM_PORTS];  // a BF start since reset
  longint      start_bf [NUM_PORTS];  // BF of the last start
  int unsigned unannounced = 0;  // starts out of sequence without a renumbering
  logic [TX_OFFSET_W-1:0] last_offset [NUM_PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      locked = 1'b0;
      foreach (settle_until[port]) settle_until[port] = 0;
    end else begin
      if (rf_start) begin
        if (locked && (model_pos != 0 || model_rfn != rf_rfn)) resyncs++;
        if (!locked || model_pos != 0 || model_rfn != rf_rfn) begin
          foreach (settle_until[port]) settle_until[port] = int'(cycle) + SETTLE;
        end
        locked = 1'b1;
        model_rfn = rf_rfn;
        model_pos = 1;
      end else if (locked) begin
        model_pos++;
        if (model_pos == RF_CYCLES) begin
          model_pos = 0;
          model_rfn = (model_rfn + 1) % 4096;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_cfg[port].tx_offset != last_offset[port] && locked) begin
          settle_until[port] = int'(cycle) + SETTLE;
        end
        last_offset[port] = port_cfg[port].tx_offset;
        if (renumber[port]) renumbers[port]++;
        if (port_time[port].bf_start) begin
          bf_starts[port]++;
          last_start[port] = int'(cycle);
        end
      end
      if (evt.valid) begin
        if (evt.id != GCNT_TIMING_RESYNC) fail("timing event with a wrong counter");
        resync_events++;
      end
    end
  end

  function automatic longint bf_index(input hfh_port_time_t time_now);
    return (longint'(time_now.rfn) * Z_COUNT + longint'(time_now.z)) * 256 + longint'(time_now.x);
  endfunction

  // The first BF start after a renumbering must begin the BF after the one given
  // with the renumbering, whatever the numbering, so that a unit can set its
  // position at the renumbering. Every other start must begin the BF after the
  // last start, because the playout prepares its play position at each start.
  always @(negedge clk) begin
    if (!rst_n) begin
      foreach (started[port]) started[port] = 1'b0;
    end else if (locked) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        int port_pos;
        bit sending;
        if (port_time[port].bf_start && !renumber[port] && !after_renumber[port] &&
            started[port] &&
            (bf_index(port_time[port]) != (start_bf[port] + 1) % (longint'(4096) * Z_COUNT * 256)))
        begin
          unannounced++;
          fail($sformatf("port %0d began BF %0d/%0d/%0d after BF %0d without a renumbering",
                         port, port_time[port].rfn, port_time[port].z, port_time[port].x,
                         start_bf[port]));
        end
        if (port_time[port].bf_start) begin
          started[port]  = 1'b1;
          start_bf[port] = bf_index(port_time[port]);
        end
        port_pos = (int'(model_pos) - int'(port_cfg[port].tx_offset) + RF_CYCLES) % RF_CYCLES;
        sending = (last_start[port] >= 0) &&
            (int'(cycle) - last_start[port] < int'(option_mult(port_cfg[port].option)));
        if ((renumber[port] || after_renumber[port]) && (port_pos % BF_CYCLES == 0) && sending &&
            !port_time[port].bf_start) begin
          held_renumbers[port]++;
        end
        if (renumber[port]) begin
          last_renumber[port]  = int'(cycle);
          after_renumber[port] = 1'b1;
          renumber_bf[port]    = bf_index(port_time[port]);
        end else if (port_time[port].bf_start && after_renumber[port]) begin
          after_renumber[port] = 1'b0;
          if (bf_index(port_time[port]) != (renumber_bf[port] + 1) % (longint'(4096) * Z_COUNT * 256))
          begin
            fail($sformatf("port %0d began BF %0d/%0d/%0d, %0d cycles after a renumbering to BF %0d",
                           port, port_time[port].rfn, port_time[port].z, port_time[port].x,
                           int'(cycle) - last_renumber[port], renumber_bf[port]));
          end
        end
      end
    end
  end

  // Compares the outputs with the model in the middle of every cycle.
  always @(negedge clk) begin
    if (rst_n && locked) begin
      int unsigned bf;
      int          port_pos;
      int unsigned port_rfn;
      bf = model_pos / BF_CYCLES;
      if (local_time.cycle != model_pos % BF_CYCLES || local_time.x != bf % 256
          || local_time.z != bf / 256 || local_time.rfn != model_rfn) begin
        fail($sformatf("local time %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d", local_time.rfn,
                       local_time.z, local_time.x, local_time.cycle, model_rfn, bf / 256,
                       bf % 256, model_pos % BF_CYCLES));
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        bit sending;
        sending = (last_start[port] >= 0) &&
            (int'(cycle) - last_start[port] < int'(option_mult(port_cfg[port].option)));
        if (port_time[port].bf_start && sending) begin
          fail($sformatf("port %0d BF start %0d cycles after the last", port,
                         int'(cycle) - last_start[port]));
        end
        port_pos = int'(model_pos) - int'(port_cfg[port].tx_offset);
        port_rfn = model_rfn;
        if (port_pos < 0) begin
          port_pos += RF_CYCLES;
          port_rfn = (port_rfn + 4095) % 4096;
        end
        bf = port_pos / BF_CYCLES;
        // An offset written in this cycle is seen by the model at the next edge.
        if (int'(cycle) > settle_until[port] && port_cfg[port].tx_offset == last_offset[port]) begin
          if ((port_pos % BF_CYCLES == 0) && sending) begin
            if (port_time[port].bf_start) fail($sformatf("port %0d BF start not withheld", port));
            withheld[port]++;
          end else if (port_time[port].bf_start != (port_pos % BF_CYCLES == 0)) begin
            fail($sformatf("port %0d BF start %0d at position %0d", port, port_time[port].bf_start,
                           port_pos));
          end else if (port_time[port].bf_start && (port_time[port].rfn != port_rfn
                       || port_time[port].z != bf / 256 || port_time[port].x != bf % 256)) begin
            fail($sformatf("port %0d BF %0d/%0d/%0d, expected %0d/%0d/%0d", port,
                           port_time[port].rfn, port_time[port].z, port_time[port].x, port_rfn,
                           bf / 256, bf % 256));
          end
        end
      end
    end
  end

  // STIMULUS
  task automatic pulse(input int unsigned rfn);
    @(negedge clk);
    rf_start = 1'b1;
    rf_rfn = 12'(rfn);
    @(negedge clk);
    rf_start = 1'b0;
  endtask

  // Pulses so that the pulse cycle is the first cycle of the next local radio frame.
  task automatic pulse_on_schedule();
    @(negedge clk);
    while (model_pos != RF_CYCLES - 1) @(negedge clk);
    @(negedge clk);
    rf_start = 1'b1;
    rf_rfn = 12'(model_rfn);
    @(negedge clk);
    rf_start = 1'b0;
  endtask

  task automatic set_offsets(input int unsigned offsets [NUM_PORTS]);
    @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) port_cfg[port].tx_offset = 22'(offsets[port]);
  endtask

  task automatic expect_count(input string what, input int unsigned seen,
                              input int unsigned expected);
    if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endtask

  // TESTS
  task automatic test_lock();
    set_offsets('{0, 1, 87, 300});
    wait_cycles(500);
    expect_count("BF starts before lock", bf_starts[0] + bf_starts[1], 0);
    expect_eq_time("time before lock", local_time, '0);
    pulse(12'd77);
    wait_cycles(20 * BF_CYCLES);
    pulse_on_schedule();
    wait_cycles(1000);
    expect_count("resyncs", resync_events, 0);
    expect_count("renumbers", renumbers[0] + renumbers[1] + renumbers[2] + renumbers[3], 0);
    if (bf_starts[3] < 20) fail("port 3 never ran");
  endtask

  task automatic expect_eq_time(input string what, input hfh_time_t seen,
                                input hfh_time_t expected);
    if (seen != expected) fail(what);
  endtask

  task automatic test_free_run();
    int unsigned offsets [NUM_PORTS];
    foreach (offsets[port]) offsets[port] = $urandom_range(RF_CYCLES - 1);
    offsets[0] = RF_CYCLES - 1;
    set_offsets(offsets);
    pulse(12'd4095);
    wait_cycles(RF_CYCLES + RF_CYCLES / 5);
    expect_count("resyncs", resync_events, 0);
    expect_count("rfn after wrap", local_time.rfn, 0);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (bf_starts[port] < BF_PER_RF) fail($sformatf("port %0d sent %0d BFs", port,
                                                      bf_starts[port]));
    end
  endtask

  task automatic test_resync();
    set_offsets('{5, 1000, 22272, 3000000});
    pulse(12'd10);
    wait_cycles(5000);
    pulse(12'd10);       // off schedule
    wait_cycles(3000);
    expect_count("resync after early pulse", resync_events, 1);
    for (int port = 0; port < NUM_PORTS; port++) begin
      expect_count($sformatf("port %0d renumbered", port), renumbers[port], 1);
    end
    pulse_on_schedule();
    wait_cycles(100);
    expect_count("no resync on schedule", resync_events, 1);
    @(negedge clk);
    while (model_pos != RF_CYCLES - 1) @(negedge clk);
    @(negedge clk);
    rf_start = 1'b1;
    rf_rfn = 12'((model_rfn + 7) % 4096);  // right cycle, wrong number
    @(negedge clk);
    rf_start = 1'b0;
    wait_cycles(3000);
    expect_count("resync on a wrong number", resync_events, 2);
    expect_count("resyncs seen by the model", resyncs, 2);
  endtask

  task automatic test_offsets();
    int unsigned offsets [NUM_PORTS];
    int unsigned last_set [NUM_PORTS] = '{0, 0, 0, 0};
    pulse(12'd300);
    wait_cycles(200);
    for (int round = 0; round < 6; round++) begin
      int unsigned earlier [NUM_PORTS];
      foreach (offsets[port]) begin
        unique case ($urandom_range(3))
          0: offsets[port] = $urandom_range(200);
          1: offsets[port] = RF_CYCLES - 1 - $urandom_range(200);
          default: offsets[port] = $urandom_range(RF_CYCLES - 1);
        endcase
      end
      earlier = renumbers;
      set_offsets(offsets);
      wait_cycles(3 * BF_CYCLES + $urandom_range(200));
      foreach (offsets[port]) begin
        expect_count($sformatf("port %0d renumbers", port), renumbers[port] - earlier[port],
                     offsets[port] != last_set[port]);
        last_set[port] = offsets[port];
      end
    end
    // rewriting the same offset is not a jump
    begin
      int unsigned earlier [NUM_PORTS];
      earlier = renumbers;
      set_offsets(offsets);
      wait_cycles(200);
      foreach (offsets[port]) expect_count("same offset", renumbers[port], earlier[port]);
      // a whole number of radio frames away would be the same numbering, one cycle is not
      offsets[1] = (offsets[1] + 1) % RF_CYCLES;
      set_offsets(offsets);
      wait_cycles(200);
      expect_count("one cycle jump", renumbers[1], earlier[1] + 1);
    end
  endtask

  task automatic test_reset_mid_operation();
    set_offsets('{10, 20, 30, 40});
    pulse(12'd1);
    wait_cycles(2000 + $urandom_range(500));
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    if (port_time[0].bf_start || evt.valid || local_time != '0) fail("outputs active in reset");
    // a pulse in the first cycle after reset locks again
    @(negedge clk);
    rst_n = 1'b1;
    rf_start = 1'b1;
    rf_rfn = 12'd900;
    @(negedge clk);
    rf_start = 1'b0;
    wait_cycles(3000);
    expect_count("no resync after reset", resync_events, 0);
    if (bf_starts[3] < 10) fail("port 3 idle after reset");
  endtask

  // A port realigned in the last cycles of a radio frame computes a position one frame
  // ahead, exactly at the frame length for one of the four ports.
  task automatic test_offset_frame_end();
    int unsigned earlier [NUM_PORTS];
    set_offsets('{100, 200, 300, 400});
    pulse(12'd4095);
    wait_cycles(200);
    for (int round = 0; round < 2; round++) begin
      wait (model_pos == RF_CYCLES - 20 - 2 * round);
      @(negedge clk);
      earlier = renumbers;
      set_offsets('{10, 11, 12, 13});
      wait_cycles(3 * BF_CYCLES);
      foreach (earlier[port]) expect_count("frame end renumbers", renumbers[port] - earlier[port], 1);
      set_offsets('{100, 200, 300, 400});
      wait_cycles(3 * BF_CYCLES);
    end
  endtask

  // With option 10 a BF takes 48 of its 87 cycles, so most jumps bring the new
  // numbering's first start into the BF under way.
  task automatic test_offset_within_bf();
    int unsigned offsets [NUM_PORTS];
    int unsigned total = 0;
    for (int port = 0; port < NUM_PORTS; port++) port_cfg[port].option = 4'd10;
    pulse(12'd7);
    wait_cycles(200);
    for (int round = 0; round < 24; round++) begin
      foreach (offsets[port]) offsets[port] = $urandom_range(RF_CYCLES - 1);
      set_offsets(offsets);
      wait_cycles(2 * BF_CYCLES + $urandom_range(BF_CYCLES));
    end
    foreach (withheld[port]) total += withheld[port];
    if (total == 0) fail("no BF start withheld");
    $display("%0d BF starts withheld", total);
  endtask

  // TX_OFFSET writes that put the new numbering's first BF start k cycles after a
  // BF start, with the jump j cycles after it (j <= k). For k < m that start falls
  // in the beats of the BF under way and is withheld, and the renumbering must
  // come with it. Options 10 and 7A take the long BFs, 7 and 5 the shorter ones.
  task automatic test_renumber_in_beats();
    int unsigned options [NUM_PORTS] = '{10, 11, 7, 5};
    int unsigned held_expected = 0;
    int unsigned held_total = 0;
    for (int port = 0; port < NUM_PORTS; port++) port_cfg[port].option = 4'(options[port]);
    set_offsets('{0, 300, 5000, 2000000});
    pulse(12'd40);
    wait_cycles(4 * BF_CYCLES);
    for (int round = 0; round < 64; round++) begin
      int unsigned port;
      int unsigned m;
      int unsigned k;
      int unsigned j;
      int unsigned earlier;
      int          start;
      int          expected_at;
      longint      offset;
      port = round % NUM_PORTS;
      m = option_mult(port_cfg[port].option);
      unique case (round / NUM_PORTS % 4)
        0: k = 2;
        1: k = m - 1;
        2: k = $urandom_range(m - 1, 2);
        default: k = $urandom_range(m + 2, 2);
      endcase
      j = (round / (4 * NUM_PORTS) == 3) ? k : $urandom_range(k - 1, 1);
      if (round / NUM_PORTS % 4 == 3 && $urandom_range(1) == 0) j = 1;
      do @(negedge clk); while (!port_time[port].bf_start);
      start = int'(cycle) + BF_CYCLES;
      // The jump takes effect 32 cycles after the cycle that first sees the write.
      wait_cycles(BF_CYCLES + j - 32);
      offset = longint'(port_cfg[port].tx_offset) + longint'(k)
             + longint'(BF_CYCLES) * longint'($urandom_range(2000, 1));
      if ($urandom_range(1) == 0) offset -= longint'(BF_CYCLES) * 4000;
      if (offset < 0) offset += longint'(RF_CYCLES);
      earlier = renumbers[port];
      port_cfg[port].tx_offset = 22'(offset % longint'(RF_CYCLES));
      wait_cycles(3 * BF_CYCLES);
      expect_count($sformatf("port %0d renumbers in round %0d", port, round),
                   renumbers[port] - earlier, 1);
      expected_at = start + int'((k < m) ? k : j);
      if (k < m) held_expected++;
      if (last_renumber[port] != expected_at) begin
        fail($sformatf("port %0d, start at %0d, k %0d, j %0d: renumbered in cycle %0d, expected %0d",
                       port, start, k, j, last_renumber[port], expected_at));
      end
    end
    foreach (held_renumbers[port]) held_total += held_renumbers[port];
    expect_count("first starts withheld after a jump", held_total, held_expected);
    $display("%0d first starts withheld after a jump", held_total);
  endtask

  // Off-schedule pulses with long BFs. Each directed round first gives the port an
  // offset such that a pulse j cycles before the jump puts the new numbering's first
  // start k cycles after the BF start under way, with j < k < m. Random pulses follow.
  task automatic test_resync_within_bf();
    int unsigned offsets [NUM_PORTS];
    int unsigned held_total = 0;
    port_cfg[0].option = 4'd10;
    port_cfg[1].option = 4'd11;
    port_cfg[2].option = 4'd10;
    port_cfg[3].option = 4'd11;
    foreach (offsets[port]) offsets[port] = $urandom_range(RF_CYCLES - 1);
    set_offsets(offsets);
    pulse(12'd3);
    wait_cycles(4 * BF_CYCLES);
    for (int round = 0; round < 16; round++) begin
      int unsigned port;
      int unsigned m;
      int unsigned k;
      int unsigned j;
      int          start;
      port = round % 2;
      m = option_mult(port_cfg[port].option);
      unique case (round / 2 % 4)
        0: k = 2;
        1: k = m - 1;
        default: k = $urandom_range(m - 1, 2);
      endcase
      j = (round / 2 % 4 == 3) ? k - 1 : $urandom_range(k - 1, 1);
      offsets[port] = (k + BF_CYCLES + 33 - j) % BF_CYCLES
                    + BF_CYCLES * $urandom_range(RF_CYCLES / BF_CYCLES - 1);
      set_offsets(offsets);
      wait_cycles(4 * BF_CYCLES);
      do @(negedge clk); while (!port_time[port].bf_start);
      start = int'(cycle) + BF_CYCLES;
      // The pulse cycle is local position 0, and the jump comes 33 cycles later.
      wait_cycles(BF_CYCLES + j - 34);
      pulse($urandom_range(4095));
      wait_cycles(3 * BF_CYCLES);
      if (last_renumber[port] != start + int'(k)) begin
        fail($sformatf("port %0d, start at %0d, k %0d, j %0d: renumbered in cycle %0d, expected %0d",
                       port, start, k, j, last_renumber[port], start + int'(k)));
      end
    end
    for (int round = 0; round < 30; round++) begin
      wait_cycles($urandom_range(15 * BF_CYCLES, 5 * BF_CYCLES));
      pulse($urandom_range(4095));
    end
    wait_cycles(3 * BF_CYCLES);
    foreach (held_renumbers[port]) held_total += held_renumbers[port];
    if (held_total < 16) fail($sformatf("%0d first starts withheld after a jump", held_total));
    $display("%0d first starts withheld after a jump", held_total);
  endtask

  // A TX_OFFSET write or an off-schedule pulse whose jump takes effect in each
  // cycle j of a BF of an option-10 or option-7A port, with the new numbering's
  // first start k cycles after that BF's start. Writes take every k up to m + 1
  // and three more, pulses eight values of k. The monitors above check each
  // renumbering and every start after it.
  task automatic test_renumber_every_cycle();
    int unsigned offsets [NUM_PORTS] = '{1000, 2000, 3000, 4000};
    int unsigned rounds = 0;
    int unsigned held_total = 0;
    port_cfg[0].option = 4'd10;
    port_cfg[1].option = 4'd11;
    port_cfg[2].option = 4'd7;
    port_cfg[3].option = 4'd1;
    set_offsets(offsets);
    pulse(12'd9);
    wait_cycles(4 * BF_CYCLES);
    for (int port = 0; port < 2; port++) begin
      int unsigned m;
      m = option_mult(port_cfg[port].option);
      for (int unsigned j = 0; j < BF_CYCLES; j++) begin
        int unsigned ks[$];
        ks = {};
        for (int unsigned k = 0; k <= m + 1; k++) ks.push_back(k);
        repeat (3) ks.push_back($urandom_range(BF_CYCLES - 1, m + 2));
        foreach (ks[index]) begin
          longint offset;
          int unsigned earlier;
          do @(negedge clk); while (!port_time[port].bf_start);
          wait_cycles(BF_CYCLES + j - 32);
          offset = longint'(port_cfg[port].tx_offset) + longint'(ks[index])
                 + longint'(BF_CYCLES) * longint'($urandom_range(2000, 1));
          if ($urandom_range(1) == 0) offset -= longint'(BF_CYCLES) * 4000;
          if (offset < 0) offset += longint'(RF_CYCLES);
          earlier = renumbers[port];
          port_cfg[port].tx_offset = 22'(offset % longint'(RF_CYCLES));
          wait_cycles(2 * BF_CYCLES);
          expect_count($sformatf("port %0d renumbers after a write, j %0d, k %0d", port, j,
                                 ks[index]), renumbers[port] - earlier, 1);
          rounds++;
        end
        ks = {0, 1, 2, m - 2, m - 1, m, m + 1, $urandom_range(BF_CYCLES - 1, m + 2)};
        foreach (ks[index]) begin
          int unsigned earlier;
          offsets[port] = (ks[index] + BF_CYCLES + 33 - j) % BF_CYCLES
                        + BF_CYCLES * $urandom_range(RF_CYCLES / BF_CYCLES - 1);
          set_offsets(offsets);
          wait_cycles(2 * BF_CYCLES);
          do @(negedge clk); while (!port_time[port].bf_start);
          // The pulse cycle is local position 0, and the jump comes 33 cycles later.
          wait_cycles(BF_CYCLES + j - 34);
          earlier = renumbers[port];
          pulse($urandom_range(4095));
          wait_cycles(2 * BF_CYCLES);
          expect_count($sformatf("port %0d renumbers after a pulse, j %0d, k %0d", port, j,
                                 ks[index]), renumbers[port] - earlier, 1);
          rounds++;
        end
      end
    end
    foreach (held_renumbers[port]) held_total += held_renumbers[port];
    if (held_total < 2 * BF_CYCLES) fail($sformatf("%0d first starts withheld after a jump",
                                                   held_total));
    $display("%0d renumberings, %0d first starts withheld, %0d starts out of sequence", rounds,
             held_total, unannounced);
  endtask

  task automatic run_test(input string name);
    unique case (name)
      "lock":                test_lock();
      "free_run":            test_free_run();
      "resync":              test_resync();
      "offsets":             test_offsets();
      "reset_mid_operation": test_reset_mid_operation();
      "offset_frame_end":    test_offset_frame_end();
      "offset_within_bf":    test_offset_within_bf();
      "renumber_in_beats":   test_renumber_in_beats();
      "resync_within_bf":    test_resync_within_bf();
      "renumber_every_cycle": test_renumber_every_cycle();
      default:               fail({"unknown test ", name});
    endcase
  endtask

  // WATCHDOG
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lock";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (renumbers[port]) renumbers[port] = 0;
    foreach (bf_starts[port]) bf_starts[port] = 0;
    foreach (last_start[port]) last_start[port] = -1;
    foreach (withheld[port]) withheld[port] = 0;
    foreach (held_renumbers[port]) held_renumbers[port] = 0;
    foreach (last_renumber[port]) last_renumber[port] = -1;
    foreach (after_renumber[port]) after_renumber[port] = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    run_test(test_name);
    wait_cycles(5);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
