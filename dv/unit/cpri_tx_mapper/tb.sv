module tb;
  import hfh_pkg::*;
  import hfh_playout_pkg::*;

  localparam int unsigned BF_BYTES_MAX = 16 * MAX_MULT;
  localparam int unsigned WATCHDOG = 200_000;

  typedef logic [8*BF_BYTES_MAX-1:0] bf_image_t;

  typedef struct {
    int unsigned port;
    int unsigned slot;
    int unsigned delay;
    bf_image_t   image;
  } job_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // STIMULUS STATE
  hfh_port_cfg_t  [NUM_PORTS-1:0]                                  port_cfg;
  logic                                                            dl_clear;
  hfh_port_time_t [NUM_PORTS-1:0]                                  port_time;
  logic           [NUM_PORTS-1:0][   FB_SLOT_W-1:0]                next_slot;
  logic           [NUM_PORTS-1:0][    FB_SLOTS-1:0]                slot_ready;
  logic           [NUM_PORTS-1:0]                                  discard;
  bit                                                              jump_request [NUM_PORTS];
  bit                                                              job_stale;
  logic           [ FB_BANKS-1:0]                                  wr_valid;
  logic           [ FB_BANKS-1:0][   FB_ADDR_W-1:0]                wr_addr;
  logic           [ FB_BANKS-1:0][       ROW_W-1:0]                wr_data;
  hfh_cw_tx_t     [NUM_PORTS-1:0]                                  tunnel_word;

  // DUT SIGNALS
  logic           [NUM_PORTS-1:0][FB_ROW_IDX_W-1:0]                fb_rows;
  logic           [NUM_PORTS-1:0][    FB_SLOTS-1:0][FB_ADDR_W-1:0] fb_slot_base;
  logic           [NUM_PORTS-1:0]                                  rd_open;
  logic           [NUM_PORTS-1:0]                                  rd_bank;
  logic           [NUM_PORTS-1:0]                                  rd_valid;
  logic           [NUM_PORTS-1:0][   FB_ADDR_W-1:0]                rd_addr;
  logic           [NUM_PORTS-1:0]                                  rsp_valid;
  logic           [NUM_PORTS-1:0][       ROW_W-1:0]                rsp_data;
  logic           [NUM_PORTS-1:0]                                  tx_valid;
  logic           [NUM_PORTS-1:0][      BEAT_W-1:0]                tx_data;
  logic           [NUM_PORTS-1:0]                                  tx_bf_start;
  logic           [NUM_PORTS-1:0][         Z_W-1:0]                tx_z;
  logic           [NUM_PORTS-1:0][         X_W-1:0]                tx_x;

  hfh_dl_frame_buffer u_frame_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_port_cfg     (port_cfg),
      .tim_tx_port_time  (port_time),
      .pl_tx_next_slot   (next_slot),
      .fb_rows           (fb_rows),
      .fb_slot_base      (fb_slot_base),
      .pl_fb_wr_valid    (wr_valid),
      .pl_fb_wr_addr     (wr_addr),
      .pl_fb_wr_data     (wr_data),
      .fb_tx_rd_open     (rd_open),
      .fb_tx_rd_bank     (rd_bank),
      .tx_fb_rd_valid    (rd_valid),
      .tx_fb_rd_addr     (rd_addr),
      .fb_tx_rd_rsp_valid(rsp_valid),
      .fb_tx_rd_rsp_data (rsp_data)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_mapper
    hfh_cpri_tx_mapper u_mapper (
        .clk                (clk),
        .rst_n              (rst_n),
        .regs_port_cfg      (port_cfg[port]),
        .regs_dl_clear      (dl_clear),
        .tim_tx_port_time   (port_time[port]),
        .tn_tm_cw           (tunnel_word[port]),
        .pl_tx_next_slot    (next_slot[port]),
        .pl_tx_slot_ready   (slot_ready[port]),
        .pl_tx_discard      (discard[port]),
        .fb_rows            (fb_rows[port]),
        .fb_slot_base       (fb_slot_base[port]),
        .fb_tx_rd_open      (rd_open[port]),
        .fb_tx_rd_bank      (rd_bank[port]),
        .tx_fb_rd_valid     (rd_valid[port]),
        .tx_fb_rd_addr      (rd_addr[port]),
        .fb_tx_rd_rsp_valid (rsp_valid[port]),
        .fb_tx_rd_rsp_data  (rsp_data[port]),
        .hfh_pcs_tx_valid   (tx_valid[port]),
        .hfh_pcs_tx_data    (tx_data[port]),
        .hfh_pcs_tx_bf_start(tx_bf_start[port]),
        .hfh_pcs_tx_z       (tx_z[port]),
        .hfh_pcs_tx_x       (tx_x[port])
    );
  end

  // PORT TIMING MODEL
  int unsigned             cycle;
  int unsigned             phase   [NUM_PORTS];
  logic        [RFN_W-1:0] rfn     [NUM_PORTS];
  logic        [  Z_W-1:0] z       [NUM_PORTS];
  logic        [  X_W-1:0] x       [NUM_PORTS];
  int unsigned             bf_count[NUM_PORTS];
  bit                      running;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_time[port].bf_start = running && ((cycle % BF_CYCLES) == phase[port]);
      port_time[port].rfn      = rfn[port];
      port_time[port].z        = z[port];
      port_time[port].x        = x[port];
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      discard[port] = port_time[port].bf_start && jump_request[port];
    end
  end

  // TUNNEL MODEL
  // Each BF gets a random word whose tag matches or misses the BF, with
  // every byte random so that bytes past Tcw must be masked by the mapper.
  typedef enum int unsigned {
    CW_MATCH,
    CW_Z_MISS,
    CW_X_MISS,
    CW_INVALID
  } cw_kind_e;

  bit                          tunnel_on;
  cw_kind_e                    cw_kind         [NUM_PORTS];
  logic        [CW_WORD_W-1:0] cw_bits         [NUM_PORTS];
  logic        [      Z_W-1:0] cw_z_flip       [NUM_PORTS];
  logic        [      X_W-1:0] cw_x_flip       [NUM_PORTS];
  int unsigned                 cw_inserted     [NUM_PORTS];
  int unsigned                 cw_ignored;
  int unsigned                 cw_sync_refused;
  int unsigned                 cw_sc2_tunneled;
  int unsigned                 cw_sc2_kept;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      tunnel_word[port].valid = tunnel_on && (cw_kind[port] != CW_INVALID);
      tunnel_word[port].z     = z[port] ^ cw_z_flip[port];
      tunnel_word[port].x     = x[port] ^ cw_x_flip[port];
      tunnel_word[port].word  = cw_bits[port];
    end
  end

  task automatic draw_tunnel_word(int unsigned port);
    int unsigned roll = $urandom_range(9);
    cw_kind[port]   = (roll < 6) ? CW_MATCH : (roll == 6) ? CW_Z_MISS : (roll == 7) ? CW_X_MISS :
        CW_INVALID;
    cw_bits[port] = {$urandom, $urandom, $urandom, $urandom};
    cw_z_flip[port] = '0;
    cw_x_flip[port] = '0;
    if (cw_kind[port] == CW_Z_MISS) cw_z_flip[port] = Z_W'($urandom_range(255, 1));
    if (cw_kind[port] == CW_X_MISS) cw_x_flip[port] = X_W'($urandom_range(255, 1));
  endtask

  // Tcw / 8 from the CPRI option table
  function automatic int unsigned tcw_bytes_of(int unsigned option);
    case (option)
      1: return 1;
      2: return 2;
      3: return 4;
      4: return 5;
      5: return 8;
      6: return 10;
      7: return 16;
      default: return 16;
    endcase
  endfunction

  // REFERENCE
  bf_image_t             images    [NUM_PORTS] [int];
  job_t                  jobs      [        $];
  int unsigned           errors;
  int unsigned           checked   [NUM_PORTS];
  int unsigned           sent_count[NUM_PORTS];
  int unsigned           beat_index[NUM_PORTS];
  int unsigned           head_bytes[NUM_PORTS];
  bit                    sending   [NUM_PORTS];
  bf_image_t             expect_bf [NUM_PORTS];
  logic        [Z_W-1:0] expect_z  [NUM_PORTS];
  logic        [X_W-1:0] expect_x  [NUM_PORTS];
  int unsigned           job_wait;
  int unsigned           job_row;
  bit                    job_busy;
  job_t                  job;

  function automatic int unsigned mult_of(int unsigned port);
    return int'(option_mult(port_cfg[port].option));
  endfunction

  function automatic logic [7:0] control_byte(int unsigned port, logic [RFN_W-1:0] frame,
                                              logic [Z_W-1:0] hyper, logic [X_W-1:0] basic);
    int unsigned ns = basic % 64;
    int unsigned xs = basic / 64;
    if (basic == 0) return 8'hBC;
    if (basic == 64) return hyper;
    if (basic == 128) return frame[7:0];
    if (basic == 192) return {4'h0, frame[11:8]};
    if (ns == 2) return port_cfg[port].subchannel2[8*xs+:8];
    return 8'h00;
  endfunction

  function automatic bf_image_t random_image(int unsigned port);
    bf_image_t   image = '0;
    int unsigned m = mult_of(port);
    for (int unsigned i = m; i < 16 * m; i++) begin
      image[8*i+:8] = 8'($urandom);
    end
    return image;
  endfunction

  task automatic report(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // Expected word 0 of a BF with the tunnel model driving
  task automatic check_tunnel(int unsigned port);
    int unsigned t = tcw_bytes_of(port_cfg[port].option);
    bit sync_word = (x[port] % 64) == 0;
    bit subchannel2 = (x[port] % 64) == 2;
    if (cw_kind[port] == CW_MATCH && sync_word) begin
      cw_sync_refused++;
    end else if (cw_kind[port] == CW_MATCH) begin
      for (int unsigned i = 0; i < t; i++) expect_bf[port][8*i+:8] = cw_bits[port][8*i+:8];
      head_bytes[port] = t;
      cw_inserted[port]++;
      if (subchannel2) cw_sc2_tunneled++;
    end else begin
      if (cw_kind[port] != CW_INVALID) cw_ignored++;
      if (subchannel2) cw_sc2_kept++;
    end
  endtask

  // BEAT CHECK
  task automatic check_port(int unsigned port);
    int unsigned m = mult_of(port);
    logic [BEAT_W-1:0] expect_beat;
    if (!port_cfg[port].enable) begin
      if (tx_valid[port]) report($sformatf("port %0d sends while disabled", port));
      return;
    end
    if (port_time[port].bf_start) begin
      if (sending[port]) report($sformatf("port %0d BF cut short", port));
      if (!tx_valid[port] || !tx_bf_start[port]) begin
        report($sformatf("port %0d missed the BF start", port));
      end
      expect_bf[port] = images[port].exists(sent_count[port]) ? images[port][sent_count[port]] : '0;
      expect_bf[port][7:0] = control_byte(port, rfn[port], z[port], x[port]);
      head_bytes[port] = 1;
      if (tunnel_on) check_tunnel(port);
      expect_z[port] = z[port];
      expect_x[port] = x[port];
      beat_index[port] = 0;
      sending[port] = 1'b1;
    end else if (sending[port]) begin
      beat_index[port]++;
      if (tx_bf_start[port]) report($sformatf("port %0d stray bf_start", port));
    end else if (tx_valid[port]) begin
      report($sformatf("port %0d beat outside a BF", port));
    end
    if (!sending[port]) return;
    if (!tx_valid[port]) begin
      report($sformatf("port %0d gap at beat %0d", port, beat_index[port]));
    end
    expect_beat = expect_bf[port][BEAT_W*beat_index[port]+:BEAT_W];
    if (dl_clear) begin
      expect_beat = '0;
      if (beat_index[port] == 0) begin
        for (int unsigned i = 0; i < head_bytes[port]; i++)
        expect_beat[8*i+:8] = expect_bf[port][8*i+:8];
      end
    end
    if (tx_data[port] !== expect_beat) begin
      report($sformatf(
             "port %0d BF %0d beat %0d data %h expected %h",
             port,
             sent_count[port],
             beat_index[port],
             tx_data[port],
             expect_beat
             ));
    end
    if (tx_z[port] !== expect_z[port] || tx_x[port] !== expect_x[port]) begin
      report($sformatf(
             "port %0d Z/X %0d/%0d expected %0d/%0d",
             port,
             tx_z[port],
             tx_x[port],
             expect_z[port],
             expect_x[port]
             ));
    end
    if (beat_index[port] == m - 1) begin
      sending[port] = 1'b0;
      checked[port]++;
    end
  endtask

  // PLAYOUT MODEL
  // Slot bookkeeping follows the playout. Rows of BF n+2 are written after
  // BF n starts, two per cycle, one job at a time.
  always @(posedge clk) begin
    if (rst_n) begin
      // A renumbered BF and the one prepared before it go out with zero IQ
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (discard[port]) begin
          images[port].delete(sent_count[port]);
          images[port].delete(sent_count[port] + 1);
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) check_port(port);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_time[port].bf_start) draw_tunnel_word(port);
      end

      wr_valid <= '0;
      // Ready rises the cycle after the last write, as the merger does
      if (job_busy) begin
        if (job_wait != 0) begin
          job_wait--;
        end else if (job_row >= fb_rows[job.port]) begin
          job_busy = 1'b0;
          if (!job_stale) slot_ready[job.port][job.slot] <= 1'b1;
        end else begin
          for (int lane = 0; lane < FB_BANKS; lane++) begin
            if (job_row + lane < fb_rows[job.port]) begin
              wr_valid[lane] <= 1'b1;
              wr_addr[lane]  <= fb_slot_base[job.port][job.slot] + FB_ADDR_W'(job_row + lane);
              wr_data[lane]  <= job.image[ROW_W*(job_row+lane)+:ROW_W];
            end
          end
          job_row += FB_BANKS;
        end
      end
      if (!job_busy && jobs.size() != 0) begin
        job       = jobs.pop_front();
        job_stale = 1'b0;
        job_busy  = 1'b1;
        job_row   = 0;
        job_wait  = job.delay;
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (discard[port]) begin
          job_t kept[$];
          foreach (jobs[i]) if (jobs[i].port != port) kept.push_back(jobs[i]);
          jobs = kept;
          if (job_busy && job.port == port) job_stale = 1'b1;
          jump_request[port] = 1'b0;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_time[port].bf_start && port_cfg[port].enable) begin
          job_t next_job;
          int unsigned prep;
          prep = (next_slot[port] + 2) % FB_SLOTS;
          next_job.port = port;
          next_job.slot = prep;
          next_job.delay = $urandom_range(8);
          next_job.image = random_image(port);
          images[port][sent_count[port]+2] = next_job.image;
          jobs.push_back(next_job);
          slot_ready[port][prep] <= 1'b0;
          if (discard[port]) slot_ready[port] <= '0;
          next_slot[port] <= FB_SLOT_W'((next_slot[port] + 1) % FB_SLOTS);
          sent_count[port]++;
        end
        if (port_time[port].bf_start) begin
          if (x[port] == 8'd255) begin
            if (z[port] == Z_W'(Z_COUNT - 1)) begin
              z[port]   <= '0;
              rfn[port] <= rfn[port] + 1'b1;
            end else begin
              z[port] <= z[port] + 1'b1;
            end
          end
          x[port] <= x[port] + 1'b1;
        end
      end
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) begin
        $display("TEST FAILED: watchdog");
        $finish;
      end
    end
  end

  // TEST CONTROL
  task automatic configure(int unsigned port, int unsigned option, int unsigned start_phase);
    port_cfg[port]             = '0;
    port_cfg[port].enable      = (option != 0);
    port_cfg[port].option      = OPTION_W'(option);
    port_cfg[port].subchannel2 = $urandom;
    phase[port]                = start_phase;
    rfn[port]                  = RFN_W'($urandom);
    z[port]                    = Z_W'($urandom_range(Z_COUNT - 1));
    x[port]                    = X_W'($urandom);
  endtask

  task automatic start_traffic();
    for (int port = 0; port < NUM_PORTS; port++) begin
      images[port].delete();
      sent_count[port] = 0;
      sending[port]    = 1'b0;
      checked[port]    = 0;
      next_slot[port]  = '0;
      slot_ready[port] = '0;
      jump_request[port] = 1'b0;
      draw_tunnel_word(port);
    end
    jobs.delete();
    job_busy = 1'b0;
    wr_valid = '0;
    repeat (3) @(posedge clk);
    running = 1'b1;
  endtask

  task automatic run_bfs(int unsigned count);
    repeat (count * BF_CYCLES) @(posedge clk);
  endtask

  task automatic stop_traffic();
    running = 1'b0;
    repeat (BF_CYCLES + 4) @(posedge clk);
  endtask

  // Options whose multipliers add up to at most 96
  task automatic random_mix();
    int unsigned total = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int unsigned option;
      do option = $urandom_range(11, 1); while (total + option_mult(4'(option)) > MAX_MULT * 2);
      total += option_mult(4'(option));
      configure(port, option, $urandom_range(BF_CYCLES - 1));
    end
  endtask

  task automatic expect_tunnel_coverage();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_cfg[port].enable && cw_inserted[port] == 0) begin
        report($sformatf("port %0d never had a word inserted", port));
      end
    end
    if (cw_ignored == 0) report("no mismatched tag was sent");
    if (cw_sync_refused == 0) report("no tunneled word was offered at X = 0, 64, 128 or 192");
    if (cw_sc2_tunneled == 0 || cw_sc2_kept == 0) report("subchannel 2 not covered both ways");
  endtask

  task automatic expect_checked(int unsigned minimum);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_cfg[port].enable && checked[port] < minimum) begin
        report($sformatf(
               "port %0d sent %0d BFs, expected at least %0d", port, checked[port], minimum));
      end
    end
  endtask

  initial begin
    string       name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "options";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    port_cfg = '0;
    dl_clear = 1'b0;
    running  = 1'b0;
    cycle    = 0;
    errors   = 0;
    tunnel_on = 1'b0;
    cw_ignored = 0;
    cw_sync_refused = 0;
    cw_sc2_tunneled = 0;
    cw_sc2_kept = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      phase[port] = 0;
      cw_inserted[port] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (name)
      "control_words": begin
        // Every X, across the Z wrap and the radio frame number wrap
        configure(0, 1, 5);
        configure(1, 3, 40);
        rfn[0] = 12'd4095;
        z[0]   = Z_W'(Z_COUNT - 1);
        x[0]   = 8'd100;
        rfn[1] = 12'd4095;
        z[1]   = Z_W'(Z_COUNT - 1);
        x[1]   = 8'd0;
        start_traffic();
        run_bfs(420);
        if (rfn[0] != 12'd0 || z[0] != 8'd1) report("port 0 did not cross the wraps");
        expect_checked(400);
      end
      "each_option": begin
        for (int option = 1; option <= 11; option++) begin
          configure(0, option, $urandom_range(BF_CYCLES - 1));
          configure(1, (option % 7) + 1, $urandom_range(BF_CYCLES - 1));
          start_traffic();
          run_bfs(12);
          expect_checked(10);
          stop_traffic();
          port_cfg = '0;
          repeat (4) @(posedge clk);
        end
      end
      "disable": begin
        // Enable alone falls while the option stays, one port at a time
        random_mix();
        start_traffic();
        run_bfs(8);
        for (int port = 0; port < NUM_PORTS; port++) begin
          repeat ($urandom_range(BF_CYCLES - 1)) @(posedge clk);
          @(negedge clk);
          port_cfg[port].enable = 1'b0;
          run_bfs(3);
        end
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (checked[port] < 8) report($sformatf("port %0d sent %0d BFs before its disable", port, checked[port]));
        end
      end
      "options": begin
        random_mix();
        start_traffic();
        run_bfs(60);
        expect_checked(58);
      end
      "aligned_option9": begin
        for (int port = 0; port < NUM_PORTS; port++) configure(port, 9, 7);
        start_traffic();
        run_bfs(60);
        expect_checked(58);
      end
      "aligned_option10": begin
        configure(0, 10, 11);
        configure(2, 10, 11);
        start_traffic();
        run_bfs(60);
        expect_checked(58);
      end
      "dl_clear": begin
        random_mix();
        start_traffic();
        repeat (6) begin
          repeat ($urandom_range(900, 100)) @(posedge clk);
          dl_clear = 1'b1;
          repeat ($urandom_range(400, 1)) @(posedge clk);
          dl_clear = 1'b0;
        end
        run_bfs(4);
        expect_checked(40);
      end
      "renumber": begin
        random_mix();
        start_traffic();
        repeat (8) begin
          int unsigned port;
          repeat ($urandom_range(1500, 300)) @(posedge clk);
          @(negedge clk);
          port = $urandom_range(NUM_PORTS - 1);
          x[port] = X_W'($urandom);
          z[port] = Z_W'($urandom_range(Z_COUNT - 1));
          jump_request[port] = 1'b1;
        end
        run_bfs(4);
        expect_checked(40);
      end
      "reset": begin
        random_mix();
        start_traffic();
        repeat (3) begin
          repeat ($urandom_range(2000, 300)) @(posedge clk);
          rst_n   = 1'b0;
          running = 1'b0;
          repeat (3) @(posedge clk);
          rst_n = 1'b1;
          start_traffic();
        end
        run_bfs(20);
        expect_checked(18);
      end
      "cw_every_option": begin
        // Options 1 to 7 give t = 1, 2, 4, 5, 8, 10, 16, and 7A to 10 give 16
        int unsigned rounds[3][NUM_PORTS] = '{'{1, 2, 3, 4}, '{5, 6, 7, 8}, '{9, 10, 11, 0}};
        tunnel_on = 1'b1;
        foreach (rounds[round]) begin
          for (int port = 0; port < NUM_PORTS; port++) begin
            configure(port, rounds[round][port], $urandom_range(BF_CYCLES - 1));
            cw_inserted[port] = 0;
          end
          start_traffic();
          run_bfs(300);
          expect_checked(298);
          expect_tunnel_coverage();
          stop_traffic();
          port_cfg = '0;
          repeat (4) @(posedge clk);
        end
      end
      "cw_dl_clear": begin
        tunnel_on = 1'b1;
        random_mix();
        start_traffic();
        repeat (20) begin
          repeat ($urandom_range(2000, 100)) @(posedge clk);
          dl_clear = 1'b1;
          repeat ($urandom_range(2000, 1)) @(posedge clk);
          dl_clear = 1'b0;
        end
        run_bfs(4);
        expect_checked(300);
        expect_tunnel_coverage();
      end
      default: report($sformatf("unknown test %s", name));
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
