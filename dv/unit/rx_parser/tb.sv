module tb;
  import hfh_pkg::*;
  import hfh_flow_cfg_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // CLOCK, RESET AND KNOBS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = !clk;

  int seed = 1;
  string test_name = "single";
  longint cycle = 0;
  longint max_cycles = 400_000;
  int errors = 0;

  int gap_pct = 0;  // MAC tvalid gaps
  int wr_stall_pct = 0;  // page buffer backpressure
  int vq_stall_pct = 0;
  int commit_stall_pct = 0;
  int evt_drain_pct = 100;  // counter queue pops per cycle
  int rsp_delay_max = 3;
  int page_limit = 1_000_000;
  bit shared_banks = 1'b0;  // playout checks on the parser's valid-bit banks

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  hfh_eth_cfg_t                     eth_cfg;
  hfh_dl_flow_cfg_t [NUM_FLOWS-1:0] flow_cfg;
  logic                             dl_clear = 1'b0;
  logic                             pb_busy = 1'b0;
  logic [NUM_FLOWS-1:0]             flow_busy = '0;  // flows the pool model is flushing
  logic                             tvalid = 1'b0;
  logic                             tready;
  logic [AXIS_W-1:0]                tdata = '0;
  logic [AXIS_KEEP_W-1:0]           tkeep = '0;
  logic                             tlast = 1'b0;
  logic                             tuser = 1'b0;
  hfh_port_time_t [NUM_PORTS-1:0]   port_time;
  logic [NUM_PORTS-1:0]             numbering_on = '1;  // ports whose numbering starts BFs
  logic [NUM_PORTS-1:0]             bf_start_now = '0;  // a BF start in this cycle as well
  hfh_bf_pos_t [NUM_PORTS-1:0]      play_pos;
  hfh_bf_pos_t [NUM_PORTS-1:0]      swept_pos;
  logic [NUM_PORTS-1:0]             renumber = '0;
  logic                             wr_valid;
  logic                             wr_ready = 1'b0;
  hfh_ring_wr_t                     wr;
  logic                             wr_done = 1'b0;
  logic                             wr_nopage = 1'b0;
  logic                             vq_valid;
  logic                             vq_ready;
  logic [FLOW_W-1:0]                vq_flow;
  logic [MSG_SLOT_W-1:0]            vq_slot;
  logic                             vq_rsp_valid = 1'b0;
  logic                             vq_rsp_set = 1'b0;
  logic                             commit_valid;
  logic                             commit_ready;
  hfh_commit_t                      commit;
  logic                             commit_rsp_valid = 1'b0;
  hfh_commit_result_e               commit_rsp_result = COMMIT_ACCEPTED;
  hfh_flow_evt_t [1:0]              flow_evt;
  hfh_global_evt_t [1:0]            global_evt;
  logic [1:0]                       evt_ready;

  // FLOW CONFIGURATION READ PORTS
  // The broadcast and the two format files follow flow_cfg. A file answers only in
  // the cycle after a request and returns junk otherwise, as the macro does.
  hfh_dl_flow_ctl_t [NUM_FLOWS-1:0] flow_ctl;
  hfh_dl_flow_fmt_t [1:0][1:0]      fmt_data;  // [DUT][check, commit]
  logic             [1:0][1:0]      fmt_req;
  logic             [1:0][1:0][FLOW_W-1:0] fmt_flow;

  function automatic hfh_dl_flow_fmt_t fmt_of(hfh_dl_flow_cfg_t cfg);
    return '{width: cfg.width, samples: cfg.samples, compressed: cfg.compressed,
             mantissa: cfg.mantissa, slot_bytes: cfg.slot_bytes, map_base: cfg.map_base,
             map_size: cfg.map_size, seq_window: cfg.seq_window};
  endfunction

  always_comb begin
    for (int f = 0; f < NUM_FLOWS; f++) begin
      flow_ctl[f] = '{enable: flow_cfg[f].enable, port: flow_cfg[f].port,
                      n_log2: flow_cfg[f].n_log2};
    end
  end

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      for (int r = 0; r < 2; r++) begin
        fmt_data[d][r] <= fmt_req[d][r] ? fmt_of(flow_cfg[fmt_flow[d][r]])
                                        : hfh_dl_flow_fmt_t'({$urandom, $urandom, $urandom});
      end
    end
  end

  // Both builds of the parser see the same inputs. The one in use drives the models,
  // and in lockstep the other must answer exactly alike, otherwise it is held in reset.
  bit             use_base = 1'b0;  // the build without the tunnel drives the models
  bit             lockstep = 1'b1;
  logic           tn_ready = 1'b1;
  logic           tn_valid;
  hfh_cw_rx_beat_t tn_beat;
  logic           tn_frame_valid;
  logic           tn_frame_good;

  typedef struct packed {
    logic                  tready;
    logic                  wr_valid;
    hfh_ring_wr_t          wr;
    logic                  vq_valid;
    logic [FLOW_W-1:0]     vq_flow;
    logic [MSG_SLOT_W-1:0] vq_slot;
    logic                  commit_valid;
    hfh_commit_t           commit;
    hfh_flow_evt_t [1:0]   flow_evt;
    hfh_global_evt_t [1:0] global_evt;
    logic                  tn_valid;
    hfh_cw_rx_beat_t       tn_beat;
    logic                  tn_frame_valid;
    logic                  tn_frame_good;
  } tb_outputs_t;

  tb_outputs_t out_tunnel;
  tb_outputs_t out_base;
  tb_outputs_t out_used;
  logic        rst_tunnel_n;
  logic        rst_base_n;

  assign rst_tunnel_n = rst_n && (!use_base || lockstep);
  assign rst_base_n = rst_n && (use_base || lockstep);
  assign out_used = use_base ? out_base : out_tunnel;
  assign tready = out_used.tready;
  assign wr_valid = out_used.wr_valid;
  assign wr = out_used.wr;
  assign vq_valid = out_used.vq_valid;
  assign vq_flow = out_used.vq_flow;
  assign vq_slot = out_used.vq_slot;
  assign commit_valid = out_used.commit_valid;
  assign commit = out_used.commit;
  assign flow_evt = out_used.flow_evt;
  assign global_evt = out_used.global_evt;
  assign tn_valid = out_used.tn_valid;
  assign tn_beat = out_used.tn_beat;
  assign tn_frame_valid = out_used.tn_frame_valid;
  assign tn_frame_good = out_used.tn_frame_good;

  hfh_rx_parser #(
    .CW_TUNNEL(1'b1)
  ) u_dut (
    .clk                     (clk),
    .rst_n                   (rst_tunnel_n),
    .regs_eth_cfg            (eth_cfg),
    .regs_dl_flow_ctl        (flow_ctl),
    .regs_dl_clear           (dl_clear),
    .pb_busy                 (pb_busy),
    .rp_regs_check_fmt_req   (fmt_req[0][0]),
    .rp_regs_check_fmt_flow  (fmt_flow[0][0]),
    .regs_rp_check_fmt       (fmt_data[0][0]),
    .rp_regs_commit_fmt_req  (fmt_req[0][1]),
    .rp_regs_commit_fmt_flow (fmt_flow[0][1]),
    .regs_rp_commit_fmt      (fmt_data[0][1]),
    .mac_hfh_rx_tvalid       (tvalid),
    .hfh_mac_rx_tready       (out_tunnel.tready),
    .mac_hfh_rx_tdata        (tdata),
    .mac_hfh_rx_tkeep        (tkeep),
    .mac_hfh_rx_tlast        (tlast),
    .mac_hfh_rx_tuser        (tuser),
    .tim_tx_port_time        (port_time),
    .pl_rp_play_pos          (play_pos),
    .pb_rp_swept_pos         (swept_pos),
    .pb_rp_port_restart      (renumber),
    .pb_rp_flow_busy         (flow_busy),
    .rp_pb_wr_valid          (out_tunnel.wr_valid),
    .pb_rp_wr_ready          (wr_ready),
    .rp_pb_wr                (out_tunnel.wr),
    .pb_rp_wr_done           (wr_done),
    .pb_rp_wr_nopage         (wr_nopage),
    .rp_pb_vq_valid          (out_tunnel.vq_valid),
    .pb_rp_vq_ready          (vq_ready),
    .rp_pb_vq_flow           (out_tunnel.vq_flow),
    .rp_pb_vq_slot           (out_tunnel.vq_slot),
    .pb_rp_vq_rsp_valid      (vq_rsp_valid),
    .pb_rp_vq_rsp_set        (vq_rsp_set),
    .rp_pb_commit_valid      (out_tunnel.commit_valid),
    .pb_rp_commit_ready      (commit_ready),
    .rp_pb_commit            (out_tunnel.commit),
    .pb_rp_commit_rsp_valid  (commit_rsp_valid),
    .pb_rp_commit_rsp_result (commit_rsp_result),
    .regs_rp_evt_ready       (evt_ready),
    .rp_regs_flow_evt        (out_tunnel.flow_evt),
    .rp_regs_global_evt      (out_tunnel.global_evt),
    .rp_tn_cw_valid          (out_tunnel.tn_valid),
    .tn_rp_cw_ready          (tn_ready),
    .rp_tn_cw                (out_tunnel.tn_beat),
    .rp_tn_frame_valid       (out_tunnel.tn_frame_valid),
    .rp_tn_frame_good        (out_tunnel.tn_frame_good)
  );

  hfh_rx_parser u_base (
    .clk                     (clk),
    .rst_n                   (rst_base_n),
    .regs_eth_cfg            (eth_cfg),
    .regs_dl_flow_ctl        (flow_ctl),
    .regs_dl_clear           (dl_clear),
    .pb_busy                 (pb_busy),
    .rp_regs_check_fmt_req   (fmt_req[1][0]),
    .rp_regs_check_fmt_flow  (fmt_flow[1][0]),
    .regs_rp_check_fmt       (fmt_data[1][0]),
    .rp_regs_commit_fmt_req  (fmt_req[1][1]),
    .rp_regs_commit_fmt_flow (fmt_flow[1][1]),
    .regs_rp_commit_fmt      (fmt_data[1][1]),
    .mac_hfh_rx_tvalid       (tvalid),
    .hfh_mac_rx_tready       (out_base.tready),
    .mac_hfh_rx_tdata        (tdata),
    .mac_hfh_rx_tkeep        (tkeep),
    .mac_hfh_rx_tlast        (tlast),
    .mac_hfh_rx_tuser        (tuser),
    .tim_tx_port_time        (port_time),
    .pl_rp_play_pos          (play_pos),
    .pb_rp_swept_pos         (swept_pos),
    .pb_rp_port_restart      (renumber),
    .pb_rp_flow_busy         (flow_busy),
    .rp_pb_wr_valid          (out_base.wr_valid),
    .pb_rp_wr_ready          (wr_ready),
    .rp_pb_wr                (out_base.wr),
    .pb_rp_wr_done           (wr_done),
    .pb_rp_wr_nopage         (wr_nopage),
    .rp_pb_vq_valid          (out_base.vq_valid),
    .pb_rp_vq_ready          (vq_ready),
    .rp_pb_vq_flow           (out_base.vq_flow),
    .rp_pb_vq_slot           (out_base.vq_slot),
    .pb_rp_vq_rsp_valid      (vq_rsp_valid),
    .pb_rp_vq_rsp_set        (vq_rsp_set),
    .rp_pb_commit_valid      (out_base.commit_valid),
    .pb_rp_commit_ready      (commit_ready),
    .rp_pb_commit            (out_base.commit),
    .pb_rp_commit_rsp_valid  (commit_rsp_valid),
    .pb_rp_commit_rsp_result (commit_rsp_result),
    .regs_rp_evt_ready       (evt_ready),
    .rp_regs_flow_evt        (out_base.flow_evt),
    .rp_regs_global_evt      (out_base.global_evt),
    .rp_tn_cw_valid          (out_base.tn_valid),
    .tn_rp_cw_ready          (tn_ready),
    .rp_tn_cw                (out_base.tn_beat),
    .rp_tn_frame_valid       (out_base.tn_frame_valid),
    .rp_tn_frame_good        (out_base.tn_frame_good)
  );

  // PORT NUMBERING
  // A running port starts a BF every 87 cycles, port p in cycle p of each
  // period counted from the end of reset, so that every port is numbered before
  // a message reaches the checks. The parser reads only the start, so the BF
  // numbers are junk.
  int bf_phase = 0;
  logic [NUM_PORTS-1:0][$bits(hfh_port_time_t)-2:0] time_junk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_phase <= 0;
    end else begin
      bf_phase <= (bf_phase + 1) % 87;
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) time_junk[p] <= ($bits(hfh_port_time_t) - 1)'($urandom);
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_time[p] = {(numbering_on[p] && (bf_phase == p)) || bf_start_now[p], time_junk[p]};
    end
  end

  function automatic void fail(string text);
    $display("[%0d] ERROR %s", cycle, text);
    errors++;
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // LOCKSTEP
  function automatic string outputs_differ(tb_outputs_t a, tb_outputs_t b);
    if (a.tready != b.tready) return "tready";
    if (a.wr_valid != b.wr_valid) return "write valid";
    if (a.vq_valid != b.vq_valid) return "valid-bit query";
    if (a.commit_valid != b.commit_valid) return "commit valid";
    if (a.wr_valid && ((a.wr.addr != b.wr.addr) || (a.wr.byte_enable != b.wr.byte_enable))) begin
      return "write address";
    end
    // Bytes without their enable carry whatever the row assembly held
    for (int j = 0; j < ROW_BYTES; j++) begin
      if (a.wr_valid && a.wr.byte_enable[j] && (a.wr.data[8*j+:8] != b.wr.data[8*j+:8])) begin
        return "write data";
      end
    end
    if (a.vq_valid && ({a.vq_flow, a.vq_slot} != {b.vq_flow, b.vq_slot})) return "query slot";
    if (a.commit_valid && (a.commit != b.commit)) return "commit";
    for (int i = 0; i < 2; i++) begin
      if ((a.flow_evt[i].valid != b.flow_evt[i].valid)
          || (a.flow_evt[i].valid && (a.flow_evt[i] != b.flow_evt[i]))) begin
        return $sformatf("flow event %0d", i);
      end
      if ((a.global_evt[i].valid != b.global_evt[i].valid)
          || (a.global_evt[i].valid && (a.global_evt[i] != b.global_evt[i]))) begin
        return $sformatf("global event %0d", i);
      end
    end
    return "";
  endfunction

  always @(posedge clk) begin
    if (rst_n && lockstep && (outputs_differ(out_tunnel, out_base) != "")) begin
      fail($sformatf("the builds with and without the tunnel answer differently (%s)",
                     outputs_differ(out_tunnel, out_base)));
    end
    if (rst_n && (out_base.tn_valid || out_base.tn_frame_valid)) begin
      fail("tunnel output raised in the build without the tunnel");
    end
  end

  `include "tb_model.svh"
  `include "tb_pool.svh"
  `include "tb_mac.svh"
  `include "tb_tunnel.svh"
  `include "tb_tests.svh"

  // TRACE
  bit trace = 1'b0;
  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (!trace || !rst_n) begin
    end else if (u_dut.ck_wr_valid && u_dut.wr_ck_ready)
      $display("[%0d] msg end=%0d flow=%0d slot=%0d st=%0d wr=%0d idx=%0d off=%0d len=%0d rb=%0d", cycle,
               u_dut.ck_wr_msg.end_marker, u_dut.ck_wr_msg.entry.flow, u_dut.ck_wr_msg.entry.slot,
               u_dut.ck_wr_msg.entry.status, u_dut.ck_wr_msg.write, u_dut.ck_wr_msg.index,
               u_dut.ck_wr_msg.data_offset, u_dut.ck_wr_msg.data_bytes, u_dut.ck_wr_msg.ring_byte);
    if (trace && u_dut.wk_ck_valid && u_dut.ck_wk_ready)
      $display("[%0d] desc end=%0d flowb=%0d x=%0d psize=%0d off=%0d", cycle, u_dut.wk_ck_desc.end_marker,
               u_dut.wk_ck_desc.header.flow_byte, u_dut.wk_ck_desc.header.x, u_dut.wk_ck_desc.header.payload_size,
               u_dut.wk_ck_desc.data_offset);
    if (trace && wr_valid && wr_ready)
      $display("[%0d] write flow=%0d ps=%0d row=%0d be=%h", cycle, wr.addr.flow, wr.addr.page_slot, wr.addr.row, wr.byte_enable);
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("watchdog: test %s did not finish in %0d cycles", test_name, max_cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    shared_banks = $test$plusargs("SHARED_BANKS");
    void'($urandom(seed));
    default_config();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run_test(test_name);
    wait_idle();
    final_checks();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
