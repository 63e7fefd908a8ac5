module tb;
  import hfh_pkg::*;

  localparam int unsigned PORT = 2;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // DUT SIGNALS
  logic                              pcs_valid;
  logic            [     BEAT_W-1:0] pcs_data;
  logic                              pcs_bf_start;
  logic            [        Z_W-1:0] pcs_z;
  logic            [        X_W-1:0] pcs_x;
  logic                              pcs_sync;
  hfh_port_cfg_t                     port_cfg;
  logic                              ul_stop;
  logic                              ul_clear;
  logic                              pb_busy;
  logic                              wr_valid;
  logic                              wr_ready;
  hfh_pool_wr_t                      wr;
  logic                              wr_done;
  logic                              done_valid;
  hfh_ul_bf_done_t                   done;
  logic            [UL_RING_MAX-1:0] ring_good;
  logic                              protect_valid;
  logic            [ UL_BFCNT_W-1:0] protect_count;
  bit                                protect_by_pick = 0;  // the scheduler's input, not the demapper's
  logic            [ UL_BFCNT_W-1:0] next_count;
  logic                              rf_start;
  logic            [      RFN_W-1:0] rfn;
  logic                              in_sync;
  hfh_global_evt_t                   evt;
  logic            [ UL_STAMP_W-1:0] sch_tick;

  hfh_cpri_rx_framer #(
      .PORT(PORT)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pcs_hfh_rx_valid    (pcs_valid),
      .pcs_hfh_rx_data     (pcs_data),
      .pcs_hfh_rx_bf_start (pcs_bf_start),
      .pcs_hfh_rx_z        (pcs_z),
      .pcs_hfh_rx_x        (pcs_x),
      .pcs_hfh_rx_sync     (pcs_sync),
      .regs_port_cfg       (port_cfg),
      .regs_ul_stop        (ul_stop),
      .regs_ul_clear       (ul_clear),
      .pb_busy             (pb_busy),
      .fr_pb_wr_valid      (wr_valid),
      .pb_fr_wr_ready      (wr_ready),
      .fr_pb_wr            (wr),
      .pb_fr_wr_done       (wr_done),
      .fr_sch_bf_done_valid(done_valid),
      .fr_sch_bf_done      (done),
      .fr_sch_ring_good    (ring_good),
      .fr_sch_next_count   (next_count),
      .sch_fr_protect_valid(protect_valid && protect_by_pick),
      .sch_fr_protect_count(protect_count),
      .dm_fr_protect_valid (protect_valid && !protect_by_pick),
      .dm_fr_protect_count (protect_count),
      .sch_fr_tick         (sch_tick),
      .fr_regs_rf_start    (rf_start),
      .fr_regs_rfn         (rfn),
      .fr_regs_in_sync     (in_sync),
      .fr_regs_evt         (evt)
  );

  // TEST STATE
  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned stall_percent = 20;
  int unsigned max_stall = 3;

  task automatic fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  // POOL MODEL
  // Rows land in a flat memory and each write completes a few cycles later, in order. A
  // stall lasts at most max_stall cycles and is followed by three ready cycles, which is
  // the page buffer's worst case for a framer.
  logic        [ROW_W-1:0] pool             [NUM_PAGES*ROWS_PER_PAGE];
  int unsigned             done_due         [                      $];
  int unsigned             stall_left = 0;
  int unsigned             ready_left = 0;
  bit                      busy_hold = 0;
  int unsigned             rows_written = 0;

  always @(posedge clk) begin
    if (rst_n && wr_valid && wr_ready) begin
      pool[{wr.addr.page, wr.addr.row}] <= wr.data;
      done_due.push_back(cycle + 1 + ($urandom % 4));
      if (done_due.size() > 1 && done_due[$] < done_due[$-1]) done_due[$] = done_due[$-1];
      rows_written++;
    end
    wr_done <= (done_due.size() != 0) && (done_due[0] <= cycle);
    if ((done_due.size() != 0) && (done_due[0] <= cycle)) void'(done_due.pop_front());
    if (busy_hold) begin
      wr_ready <= 1'b0;
    end else if (stall_left != 0) begin
      stall_left--;
      wr_ready <= 1'b0;
      if (stall_left == 0) ready_left = 3;
    end else if (ready_left != 0) begin
      ready_left--;
      wr_ready <= 1'b1;
    end else if (($urandom % 100) < stall_percent) begin
      stall_left = $urandom % max_stall;
      wr_ready <= 1'b0;
      if (stall_left == 0) ready_left = 3;
    end else begin
      wr_ready <= 1'b1;
    end
  end

  // SCHEDULER TICK
  // The low bits of the scheduler's tick step at an irregular pattern, up to once per cycle. A
  // BF done carries the value seen in the cycle after the BF's last beat.
  bit                      pcs_last = 0;
  int unsigned             pcs_serial = 0;
  bit                      last_seen_q = 0;
  int unsigned             last_serial_q = 0;
  logic [UL_STAMP_W-1:0]   stamp_of         [int unsigned];
  int unsigned             stamps_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) sch_tick <= '0;
    else if (((cycle % 7) == 0) || ((cycle % 11) == 3) || ((cycle % 29) < 4)) sch_tick <= sch_tick + 1'b1;
    last_seen_q   <= pcs_valid && pcs_last;
    last_serial_q <= pcs_serial;
    if (last_seen_q && !stamp_of.exists(last_serial_q)) stamp_of[last_serial_q] = sch_tick;
  end

  // REFERENCE MODEL
  typedef struct {
    int unsigned count;
    int unsigned slot;
    int unsigned z;
    int unsigned x;
    int unsigned rfn;
    bit          good;
    int unsigned serial;
  } bf_expect_t;

  bf_expect_t  expect_q               [             $];
  int unsigned mult;
  int unsigned iq_bytes;
  int unsigned ring_bfs;
  int unsigned ring_base;
  int unsigned bf_serial = 0;
  int unsigned model_count = 0;
  int unsigned model_rfn = 0;
  int          model_start_z = -1;  // Z of the last BF start the framer saw
  int unsigned model_bfn_low = 0;
  int          model_bfn_low_z = -1;
  int          model_prev_z = -1;
  int          model_prev_x = -1;
  int unsigned events_seen            [NUM_GLOBAL_CNT];
  int unsigned events_expected        [NUM_GLOBAL_CNT];
  int unsigned bfs_checked = 0;
  int unsigned bfs_good = 0;
  int unsigned rf_starts_seen = 0;
  int unsigned rf_starts_expected = 0;
  int unsigned rf_start_rfn_q         [             $];

  function automatic logic [7:0] iq_byte(input int unsigned serial, input int unsigned index);
    int unsigned value;
    value = (serial * 2654435761) ^ (index * 40503) ^ (seed * 97);
    return value[15:8] ^ value[7:0];
  endfunction

  function automatic int unsigned mult_of(input int unsigned option);
    case (option)
      1: return 1;
      2: return 2;
      3: return 4;
      4: return 5;
      5: return 8;
      6: return 10;
      7: return 16;
      8: return 20;
      9: return 24;
      10: return 48;
      default: return 16;
    endcase
  endfunction

  // Smallest R from 20 up with R*m a multiple of 32
  function automatic int unsigned ring_for(input int unsigned m);
    for (int unsigned r = 20; r < 64; r++) begin
      if (((r * m) % 32) == 0) return r;
    end
    return 0;
  endfunction

  task automatic configure(input int unsigned option, input int unsigned base);
    mult = mult_of(option);
    iq_bytes = 15 * mult;
    ring_bfs = ring_for(mult);
    ring_base = base;
    port_cfg = '0;
    port_cfg.enable = 1'b1;
    port_cfg.option = OPTION_W'(option);
    port_cfg.ul_ring_base = PAGE_W'(base);
    port_cfg.ul_ring_bfs = UL_RING_W'(ring_bfs);
    model_rfn = 0;
    model_start_z = -1;
    model_bfn_low_z = -1;
  endtask

  // PCS DRIVER
  // One BF per 87 cycles, the m beats spread at random over the BF period.
  typedef struct {
    int unsigned z;
    int unsigned x;
    int unsigned rfn;             // number carried in the BFN control bytes
    int unsigned beats;           // beats actually sent
    bit          sync_drop;       // sync falls in the middle of the BF
    bit          expect_good;
    bit          expect_overrun;
  } bf_send_t;

  task automatic send_bf(input bf_send_t bf);
    logic        [7:0] bytes        [];
    int unsigned       gaps;
    int unsigned       offset;
    int unsigned       slots        [];
    int unsigned       t;
    int unsigned       next_beat;
    int unsigned       drop_at;
    bf_expect_t        expect_entry;
    bit                continuity;
    bit                frame_step;

    bytes = new[16 * mult];
    foreach (bytes[j]) bytes[j] = 8'($urandom);
    case (bf.x)
      0: bytes[0] = 8'hBC;
      64: bytes[0] = 8'(bf.z);
      128: bytes[0] = 8'(bf.rfn);
      192: bytes[0] = {4'h0, 4'(bf.rfn >> 8)};
      default: ;
    endcase
    for (int unsigned i = 0; i < iq_bytes; i++) bytes[mult+i] = iq_byte(bf_serial, i);

    // Reference model of the BF numbering
    continuity = (model_prev_z < 0)
                 || ((bf.x == ((model_prev_x + 1) % 256))
                     && (bf.z == ((model_prev_x == 255) ? (model_prev_z + 1) % 150 : model_prev_z)));
    frame_step = (model_start_z >= 0) && (int'(bf.z) < model_start_z);
    if (frame_step) model_rfn = (model_rfn + 1) % 4096;
    if ((bf.x == 192) && (model_bfn_low_z == int'(bf.z))) begin
      model_rfn = {bf.rfn >> 8, model_bfn_low[7:0]} & 12'hFFF;
    end
    if (bf.x == 128) begin
      model_bfn_low   = bf.rfn & 8'hFF;
      model_bfn_low_z = bf.z;
    end else if (bf.x == 192) begin
      model_bfn_low_z = -1;
    end
    model_start_z = bf.z;
    if (frame_step) begin
      rf_starts_expected++;
      rf_start_rfn_q.push_back(model_rfn);
    end
    if (!continuity) events_expected[GCNT_PORT0_SEQUENCE+PORT]++;
    model_prev_z = bf.z;
    model_prev_x = bf.x;
    expect_entry.count = model_count % 65536;
    expect_entry.slot = model_count % ring_bfs;
    expect_entry.z = bf.z;
    expect_entry.x = bf.x;
    expect_entry.rfn = model_rfn;
    expect_entry.good = bf.expect_good && continuity && !bf.sync_drop && (bf.beats == mult);
    expect_entry.serial = bf_serial;
    expect_q.push_back(expect_entry);
    if (bf.beats != mult) events_expected[GCNT_PORT0_SEQUENCE+PORT]++;
    if (bf.sync_drop) begin
      events_expected[GCNT_PORT0_SYNC_LOSS+PORT]++;
      model_bfn_low_z = -1;
    end
    if (bf.expect_overrun) events_expected[GCNT_PORT0_UL_OVERRUN+PORT]++;
    model_count++;
    bf_serial++;

    // Beat timing within the 87 cycles
    gaps   = BF_CYCLES - mult;
    slots  = new[mult];
    offset = $urandom % (1 + (gaps < 8 ? gaps : 8));
    gaps -= offset;
    t = offset;
    for (int unsigned b = 0; b < mult; b++) begin
      slots[b] = t;
      t++;
      if (gaps > 0 && ($urandom % 3) == 0) begin
        t++;
        gaps--;
      end
    end
    drop_at   = bf.sync_drop ? slots[bf.beats/2] : BF_CYCLES;

    next_beat = 0;
    for (int unsigned c = 0; c < BF_CYCLES; c++) begin
      @(posedge clk);
      pcs_valid <= 1'b0;
      pcs_bf_start <= 1'b0;
      pcs_last <= 1'b0;
      if (c == drop_at) pcs_sync <= 1'b0;
      if (c == drop_at + 2) pcs_sync <= 1'b1;
      if ((next_beat < bf.beats) && (slots[next_beat] == c)) begin
        pcs_valid <= 1'b1;
        pcs_bf_start <= (next_beat == 0);
        pcs_last <= (next_beat == mult - 1);
        pcs_serial <= expect_entry.serial;
        pcs_z <= (next_beat == 0) ? Z_W'(bf.z) : Z_W'($urandom);
        pcs_x <= (next_beat == 0) ? X_W'(bf.x) : X_W'($urandom);
        for (int unsigned k = 0; k < 16; k++) pcs_data[8*k+:8] <= bytes[16*next_beat+k];
        next_beat++;
      end
    end
  endtask

  // Continuous stream from (z, x) with BFN values of radio frame rfn
  task automatic send_stream(inout int unsigned z, inout int unsigned x, inout int unsigned rfn_tx,
                             input int unsigned count);
    bf_send_t bf;
    for (int unsigned n = 0; n < count; n++) begin
      bf = '{
          z: z,
          x: x,
          rfn: rfn_tx,
          beats: mult,
          sync_drop: 0,
          expect_good: 1,
          expect_overrun: 0
      };
      send_bf(bf);
      x = (x + 1) % 256;
      if (x == 0) begin
        z = (z + 1) % 150;
        if (z == 0) rfn_tx = (rfn_tx + 1) % 4096;
      end
    end
  endtask

  // CHECKER
  // Every BF done is compared with the model, and a good BF's IQ bytes with the pool.
  int unsigned ring_fault_bf = 0;

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      bf_expect_t e;
      if (expect_q.size() == 0) begin
        fail("BF done without a BF sent");
      end else begin
        e = expect_q.pop_front();
        bfs_checked++;
        if ((done.bf_count != UL_BFCNT_W'(e.count)) || (done.ring_idx != UL_RING_W'(e.slot))
            || (done.z != Z_W'(e.z)) || (done.x != X_W'(e.x)) || (done.port != PORT_W'(PORT))) begin
          fail($sformatf(
               "BF done count %0d slot %0d z %0d x %0d, expected %0d %0d %0d %0d",
               done.bf_count,
               done.ring_idx,
               done.z,
               done.x,
               e.count,
               e.slot,
               e.z,
               e.x
               ));
        end
        if (done.rfn != RFN_LOW_W'(e.rfn)) begin
          fail($sformatf("BF z %0d x %0d rfn %0d, expected %0d", e.z, e.x, done.rfn, e.rfn[7:0]));
        end
        if (done.good != e.good) begin
          fail($sformatf("BF count %0d good %0d, expected %0d", e.count, done.good, e.good));
        end
        if (done.good) begin
          bfs_good++;
          if (!stamp_of.exists(e.serial)) begin
            fail($sformatf("BF count %0d done without a last beat", e.count));
          end else if (done.stamp != stamp_of[e.serial]) begin
            fail($sformatf("BF count %0d stamp %0d, expected %0d", e.count, done.stamp, stamp_of[e.serial]));
          end else begin
            stamps_checked++;
          end
          for (int unsigned i = 0; i < iq_bytes; i++) begin
            int unsigned rb;
            logic [7:0] got;
            rb  = e.slot * iq_bytes + i;
            got = pool[(ring_base*8)+(rb/32)][8*(rb%32)+:8];
            if (got !== iq_byte(e.serial, i)) begin
              fail($sformatf(
                   "BF count %0d IQ byte %0d is %h, expected %h",
                   e.count,
                   i,
                   got,
                   iq_byte(
                       e.serial, i
                   )
                   ));
              break;
            end
          end
        end
      end
    end
    if (rst_n && evt.valid) events_seen[evt.id]++;
    if (rst_n && rf_start) begin
      rf_starts_seen++;
      if (rf_start_rfn_q.size() == 0) begin
        fail($sformatf("radio frame start with rfn %0d not expected", rfn));
      end else if (rfn != RFN_W'(rf_start_rfn_q[0])) begin
        fail($sformatf("radio frame start with rfn %0d, expected %0d", rfn, rf_start_rfn_q[0]));
      end
      if (rf_start_rfn_q.size() != 0) void'(rf_start_rfn_q.pop_front());
    end
  end

  // The previous slot of a good BF must still hold its bytes while the next BF is written
  task automatic settle();
    repeat (200) @(posedge clk);
  endtask

  task automatic final_checks();
    settle();
    if (expect_q.size() != 0) fail($sformatf("%0d BFs never reported", expect_q.size()));
    for (int i = 0; i < NUM_GLOBAL_CNT; i++) begin
      if (events_seen[i] != events_expected[i]) begin
        fail($sformatf(
             "event %0d seen %0d times, expected %0d", i, events_seen[i], events_expected[i]));
      end
    end
    if (rf_starts_seen != rf_starts_expected) begin
      fail($sformatf("%0d radio frame starts, expected %0d", rf_starts_seen, rf_starts_expected));
    end
    $display("%0d BFs checked, %0d good, %0d stamps, %0d rows written", bfs_checked, bfs_good,
             stamps_checked, rows_written);
  endtask

  task automatic reset_model();
    expect_q.delete();
    model_count  = 0;
    model_prev_z = -1;
    model_prev_x = -1;
  endtask

  // TESTS
  task automatic test_option(input int unsigned option);
    int unsigned z = 3;
    int unsigned x = 250;
    int unsigned rfn_tx = 700;
    configure(option, 17);
    repeat (4) @(posedge clk);
    send_stream(z, x, rfn_tx, 2 * ring_bfs + 7);
  endtask

  task automatic test_rfn_wrap();
    int unsigned z = 149;
    int unsigned x = 120;
    int unsigned rfn_tx = 4095;
    configure(1, 5);
    repeat (4) @(posedge clk);
    send_stream(z, x, rfn_tx, 200);
    if (rfn != RFN_W'(0)) fail($sformatf("rfn %0d after the wrap, expected 0", rfn));
  endtask

  task automatic test_faults(input int unsigned option);
    int unsigned z = 10;
    int unsigned x = 0;
    int unsigned rfn_tx = 33;
    bf_send_t bf;
    configure(option, 200);
    repeat (4) @(posedge clk);
    send_stream(z, x, rfn_tx, 5);

    // X jump
    x  = x + 7;
    bf = '{z: z, x: x, rfn: rfn_tx, beats: mult, sync_drop: 0, expect_good: 1, expect_overrun: 0};
    send_bf(bf);
    x++;
    send_stream(z, x, rfn_tx, 4);

    // Sync lost in the middle of a BF
    bf = '{
        z: z,
        x: x,
        rfn: rfn_tx,
        beats: mult,
        sync_drop: 1,
        expect_good: 1,
        expect_overrun: 0
    };
    send_bf(bf);
    model_prev_z = -1;
    x++;
    send_stream(z, x, rfn_tx, 4);

    // Short BF, one beat missing
    if (mult > 1) begin
      bf = '{
          z: z,
          x: x,
          rfn: rfn_tx,
          beats: mult - 1,
          sync_drop: 0,
          expect_good: 1,
          expect_overrun: 0
      };
      send_bf(bf);
      x++;
    end
    send_stream(z, x, rfn_tx, 2 * ring_bfs);
  endtask

  // The protected BF's bytes must survive every BF written up to the limit, including the
  // padded last row, which reaches further ahead at m = 1 and 2.
  task automatic check_slot(input int unsigned count);
    int unsigned slot;
    slot = count % ring_bfs;
    for (int unsigned i = 0; i < iq_bytes; i++) begin
      int unsigned rb;
      rb = slot * iq_bytes + i;
      if (pool[(ring_base*8)+(rb/32)][8*(rb%32)+:8] !== iq_byte(count, i)) begin
        fail($sformatf("protected BF %0d byte %0d overwritten", count, i));
        break;
      end
    end
  endtask

  task automatic test_protect(input int unsigned option, input bit by_pick);
    int unsigned z = 0;
    int unsigned x = 40;
    int unsigned rfn_tx = 9;
    int unsigned limit;
    int unsigned protected_count;
    bf_send_t bf;
    configure(option, 64);
    limit = ring_bfs - ((mult == 1) ? 4 : 2);
    protect_by_pick = by_pick;
    repeat (4) @(posedge clk);
    protect_valid <= 1'b1;
    protect_count <= '0;
    send_stream(z, x, rfn_tx, limit + 1);

    // Count limit+1 would reach the slot after the protected one
    for (int n = 0; n < 3; n++) begin
      bf = '{
          z: z,
          x: x,
          rfn: rfn_tx,
          beats: mult,
          sync_drop: 0,
          expect_good: 0,
          expect_overrun: 1
      };
      send_bf(bf);
      x++;
    end
    settle();
    check_slot(0);
    if (next_count != UL_BFCNT_W'(model_count)) begin
      fail($sformatf("next BF count %0d, expected %0d", next_count, model_count));
    end

    // At m = 1 a BF in slot 14 mod 32 pads into the third slot ahead, so protect slot 17
    protect_valid <= 1'b0;
    send_stream(z, x, rfn_tx, 1);
    while ((model_count % ring_bfs) != (17 % ring_bfs)) send_stream(z, x, rfn_tx, 1);
    protected_count = model_count;
    protect_valid <= 1'b1;
    protect_count <= UL_BFCNT_W'(protected_count);
    send_stream(z, x, rfn_tx, limit + 1);
    for (int n = 0; n < 2; n++) begin
      bf = '{
          z: z,
          x: x,
          rfn: rfn_tx,
          beats: mult,
          sync_drop: 0,
          expect_good: 0,
          expect_overrun: 1
      };
      send_bf(bf);
      x++;
    end
    settle();
    check_slot(protected_count);
    protect_valid <= 1'b0;
    send_stream(z, x, rfn_tx, ring_bfs);
  endtask

  // Beats of one BF outside the model, back to back from the BF start
  task automatic send_raw_bf(input int unsigned z, input int unsigned x, input int unsigned clear_off_at);
    for (int unsigned c = 0; c < BF_CYCLES; c++) begin
      @(posedge clk);
      pcs_valid <= 1'b0;
      pcs_bf_start <= 1'b0;
      if (c == clear_off_at) ul_clear <= 1'b0;
      if (c < mult) begin
        pcs_valid <= 1'b1;
        pcs_bf_start <= (c == 0);
        pcs_z <= Z_W'(z);
        pcs_x <= X_W'(x);
        pcs_data <= {$urandom, $urandom, $urandom, $urandom};
      end
    end
  endtask

  // The uplink reset ends inside a received BF. Its remaining beats are ignored without a
  // count, and the framer starts at the next BF.
  task automatic test_clear_mid_bf(input int unsigned option);
    int unsigned z = 20;
    int unsigned x = 30;
    int unsigned rfn_tx = 100;
    configure(option, 300);
    repeat (4) @(posedge clk);
    send_stream(z, x, rfn_tx, 6);
    wait (expect_q.size() == 0);
    for (int round = 0; round < 3; round++) begin
      ul_clear <= 1'b1;
      repeat (BF_CYCLES) @(posedge clk);
      send_raw_bf(z, x, 2 + $urandom % (mult - 1));
      x++;
      model_count  = 0;
      model_prev_z = -1;
      send_stream(z, x, rfn_tx, 5);
      wait (expect_q.size() == 0);
    end
  endtask

  // The port is disabled with a pick still held, changes its option and is enabled again. Its
  // BFs are ignored until the pick is released, then the new numbering starts at 0.
  task automatic test_reenable(input bit by_pick);
    int unsigned z = 40;
    int unsigned x = 10;
    int unsigned rfn_tx = 12;
    configure(5, 100);
    protect_by_pick = by_pick;
    repeat (4) @(posedge clk);
    send_stream(z, x, rfn_tx, 8);
    protect_valid <= 1'b1;
    protect_count <= UL_BFCNT_W'(model_count - 3);
    wait (expect_q.size() == 0);
    port_cfg.enable = 1'b0;
    repeat (2 * BF_CYCLES) @(posedge clk);
    configure(9, 100);
    for (int n = 0; n < 4; n++) begin
      send_raw_bf(z, x, BF_CYCLES);
      x++;
    end
    protect_valid <= 1'b0;
    repeat (2) @(posedge clk);
    model_count  = 0;
    model_prev_z = -1;
    send_stream(z, x, rfn_tx, ring_bfs + 2);
  endtask

  task automatic test_stop_clear();
    int unsigned z = 7;
    int unsigned x = 200;
    int unsigned rfn_tx = 100;
    bf_send_t bf;
    configure(8, 300);
    repeat (4) @(posedge clk);
    send_stream(z, x, rfn_tx, 6);

    // Stop, BFs reported not good
    ul_stop <= 1'b1;
    for (int n = 0; n < 3; n++) begin
      bf = '{
          z: z,
          x: x,
          rfn: rfn_tx,
          beats: mult,
          sync_drop: 0,
          expect_good: 0,
          expect_overrun: 0
      };
      send_bf(bf);
      x++;
    end

    // Clear, counting restarts at 0 and nothing is reported meanwhile
    wait (expect_q.size() == 0);
    ul_clear <= 1'b1;
    for (int n = 0; n < 3; n++) begin
      bf_serial++;
      repeat (BF_CYCLES) @(posedge clk);
      x++;
    end
    ul_clear <= 1'b0;
    ul_stop  <= 1'b0;
    model_count  = 0;
    model_prev_z = -1;
    send_stream(z, x, rfn_tx, ring_bfs + 3);
  endtask

  // Page buffer initializing, then a BF left unfinished, a silent BF period and stray beats
  task automatic test_busy_gap();
    int unsigned z = 20;
    int unsigned x = 100;
    int unsigned rfn_tx = 5;
    bf_send_t bf;
    configure(6, 40);
    repeat (4) @(posedge clk);
    send_stream(z, x, rfn_tx, 4);

    pb_busy <= 1'b1;
    busy_hold = 1;
    for (int n = 0; n < 3; n++) begin
      bf = '{
          z: z,
          x: x,
          rfn: rfn_tx,
          beats: mult,
          sync_drop: 0,
          expect_good: 0,
          expect_overrun: 0
      };
      send_bf(bf);
      x++;
    end
    pb_busy <= 1'b0;
    busy_hold = 0;
    send_stream(z, x, rfn_tx, 3);

    bf = '{
        z: z,
        x: x,
        rfn: rfn_tx,
        beats: 2,
        sync_drop: 0,
        expect_good: 1,
        expect_overrun: 0
    };
    send_bf(bf);
    x += 2;
    repeat (BF_CYCLES) @(posedge clk);
    send_stream(z, x, rfn_tx, 3);

    // Beats without a BF start are counted once per run
    repeat (3) begin
      @(posedge clk);
      pcs_valid <= 1'b1;
      pcs_bf_start <= 1'b0;
    end
    @(posedge clk);
    pcs_valid <= 1'b0;
    events_expected[GCNT_PORT0_SEQUENCE+PORT]++;
    repeat (BF_CYCLES - 4) @(posedge clk);
    send_stream(z, x, rfn_tx, ring_bfs);
  endtask

  task automatic test_backpressure();
    int unsigned z = 1;
    int unsigned x = 1;
    int unsigned rfn_tx = 2;
    configure(10, 0);
    stall_percent = 50;
    max_stall = 3;
    repeat (4) @(posedge clk);
    send_stream(z, x, rfn_tx, 3 * ring_bfs);
  endtask

  task automatic expect_rfn(input int unsigned value);
    if (rfn != RFN_W'(value)) fail($sformatf("rfn %0d, expected %0d", rfn, value));
  endtask

  // Sync is low for whole BF periods, so those BFs never start and the next one is not
  // checked for continuity
  task automatic lose_bfs_to_sync(input int unsigned count);
    for (int unsigned c = 0; c < count * BF_CYCLES; c++) begin
      @(posedge clk);
      pcs_valid <= 1'b0;
      pcs_bf_start <= 1'b0;
      if (c == 0) pcs_sync <= 1'b0;
      if (c == count * BF_CYCLES - 4) pcs_sync <= 1'b1;
    end
    events_expected[GCNT_PORT0_SYNC_LOSS+PORT]++;
    model_bfn_low_z = -1;
    model_prev_z = -1;
  endtask

  // The Z = 0, X = 0 BF is lost while sync is down and sync returns for X = 1
  task automatic test_rfn_lost_sync(input int unsigned option);
    int unsigned z = 149;
    int unsigned x = 120;
    int unsigned rfn_tx = 511;
    configure(option, 70);
    repeat (4) @(posedge clk);
    send_stream(z, x, rfn_tx, 136);
    expect_rfn(511);

    lose_bfs_to_sync(1);
    z = 0;
    x = 1;
    rfn_tx = 512;
    send_stream(z, x, rfn_tx, 1);
    expect_rfn(512);

    // The load at X = 192 agrees with the prediction
    send_stream(z, x, rfn_tx, 193);
    expect_rfn(512);

    // Forward to the end of the radio frame, then sync is down over X = 255 and Z = 0, X = 0
    z = 149;
    x = 250;
    send_stream(z, x, rfn_tx, 5);
    lose_bfs_to_sync(2);
    z = 0;
    x = 1;
    rfn_tx = 513;
    send_stream(z, x, rfn_tx, 4);
    expect_rfn(513);
  endtask

  // BFs skipped by discontinuities, before and after the first BFN load
  task automatic test_rfn_lost_jump(input int unsigned option);
    int unsigned z = 149;
    int unsigned x = 230;
    int unsigned rfn_tx = 767;
    bf_send_t bf;
    configure(option, 120);
    repeat (4) @(posedge clk);

    // Nothing is loaded before the wrap, which still adds one
    send_stream(z, x, rfn_tx, 26);
    expect_rfn(0);
    send_stream(z, x, rfn_tx, 1);
    expect_rfn(1);
    send_stream(z, x, rfn_tx, 192);
    expect_rfn(768);

    // Forward to Z = 149, X = 250, then over X = 255 and Z = 0, X = 0 to X = 1
    z = 149;
    x = 250;
    rfn_tx = 768;
    bf = '{z: z, x: x, rfn: rfn_tx, beats: mult, sync_drop: 0, expect_good: 1, expect_overrun: 0};
    send_bf(bf);
    x++;
    send_stream(z, x, rfn_tx, 4);
    z = 0;
    x = 1;
    rfn_tx = 769;
    bf = '{z: z, x: x, rfn: rfn_tx, beats: mult, sync_drop: 0, expect_good: 1, expect_overrun: 0};
    send_bf(bf);
    expect_rfn(769);
    x++;
    send_stream(z, x, rfn_tx, 8);

    // Back to X = 0 of the same Z, which starts no radio frame
    x = 0;
    bf = '{z: z, x: x, rfn: rfn_tx, beats: mult, sync_drop: 0, expect_good: 1, expect_overrun: 0};
    send_bf(bf);
    expect_rfn(769);
    x++;
    send_stream(z, x, rfn_tx, 4);

    // Forward to Z = 5, then back to Z = 3, whose lower Z adds one
    z = 5;
    x = 0;
    bf = '{z: z, x: x, rfn: rfn_tx, beats: mult, sync_drop: 0, expect_good: 1, expect_overrun: 0};
    send_bf(bf);
    x++;
    send_stream(z, x, rfn_tx, 3);
    z = 3;
    x = 120;
    rfn_tx = 770;
    bf = '{z: z, x: x, rfn: rfn_tx, beats: mult, sync_drop: 0, expect_good: 1, expect_overrun: 0};
    send_bf(bf);
    expect_rfn(770);
    x++;
    send_stream(z, x, rfn_tx, 80);
    expect_rfn(770);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "option_1";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    pcs_valid = 1'b0;
    pcs_data = '0;
    pcs_bf_start = 1'b0;
    pcs_z = '0;
    pcs_x = '0;
    pcs_sync = 1'b1;
    port_cfg = '0;
    ul_stop = 1'b0;
    ul_clear = 1'b0;
    pb_busy = 1'b0;
    protect_valid = 1'b0;
    protect_count = '0;
    wr_ready = 1'b1;
    wr_done = 1'b0;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "option_1": test_option(1);
      "option_2": test_option(2);
      "option_3": test_option(3);
      "option_4": test_option(4);
      "option_5": test_option(5);
      "option_6": test_option(6);
      "option_7": test_option(7);
      "option_7a": test_option(11);
      "option_8": test_option(8);
      "option_9": test_option(9);
      "option_10": test_option(10);
      "rfn_wrap": test_rfn_wrap();
      "faults_1": test_faults(1);
      "faults_9": test_faults(9);
      "protect": test_protect(5, 0);
      "protect_1": test_protect(1, 0);
      "protect_2": test_protect(2, 0);
      "protect_10": test_protect(10, 0);
      "protect_pick": test_protect(5, 1);
      "protect_pick_1": test_protect(1, 1);
      "stop_clear": test_stop_clear();
      "clear_mid_bf": test_clear_mid_bf(8);
      "reenable": test_reenable(0);
      "reenable_pick": test_reenable(1);
      "clear_mid_bf_2": test_clear_mid_bf(2);
      "backpressure": test_backpressure();
      "busy_gap": test_busy_gap();
      "rfn_lost_sync": test_rfn_lost_sync(1);
      "rfn_lost_sync_9": test_rfn_lost_sync(9);
      "rfn_lost_jump": test_rfn_lost_jump(1);
      "rfn_lost_jump_10": test_rfn_lost_jump(10);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    final_checks();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
