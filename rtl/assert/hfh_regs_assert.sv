// Checks of the register block, bound into hfh_regs.
module hfh_regs_assert
  import hfh_pkg::*;
#(
  parameter int unsigned NUM_FLOW_EVT = 8,
  parameter int unsigned NUM_GLOBAL_EVT = 12,
  parameter bit          CW_TUNNEL = 1'b0,
  parameter logic [NUM_FLOW_EVT-1:0] URGENT_SOURCES = 8'b0100_0100,  // packetizer, playout
  parameter int unsigned URGENT_BACKLOG = 14,
  parameter int unsigned RIDER = 1,  // packetizer DEADLINE, carried by the SENT event
  parameter int unsigned RIDER_HOST = 2,
  parameter int unsigned HOST_BACKLOG = 3,
  parameter int unsigned NUM_RAMS = 4,
  parameter int unsigned NUM_COUNTERS = NUM_GLOBAL_CNT + (CW_TUNNEL ? NUM_PORTS * NUM_CW_CNT : 0),
  parameter int unsigned PENDING_W = $clog2(NUM_GLOBAL_EVT * ((4 * NUM_COUNTERS + 2) / 3 + 1) + 1)
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  apb_hfh_psel,
  input logic                                  apb_hfh_penable,
  input logic                                  apb_hfh_pwrite,
  input logic            [APB_ADDR_W-1:0]      apb_hfh_paddr,
  input logic            [APB_DATA_W-1:0]      apb_hfh_pwdata,
  input logic                                  hfh_apb_pready,
  input hfh_flow_evt_t   [NUM_FLOW_EVT-1:0]    flow_evt,
  input hfh_global_evt_t [NUM_GLOBAL_EVT-1:0]  global_evt,
  input logic            [NUM_FLOW_EVT-1:0]    flow_evt_ready,
  input logic            [NUM_FLOW_EVT-1:0]    event_valid,
  input logic            [NUM_FLOW_EVT-1:0]    fifo_pop,
  input logic            [NUM_FLOW_EVT-1:0]    fifo_full,
  input logic            [NUM_FLOW_EVT-1:0]    fifo_empty,
  // Only the urgent queues have their pushes counted.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic            [NUM_FLOW_EVT-1:0]    fifo_push,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                  counter_clear,
  input logic [NUM_COUNTERS-1:0][PENDING_W-1:0] pending_q,
  input logic [NUM_RAMS-1:0][NUM_FLOW_EVT-1:0] ram_request,
  input logic [NUM_RAMS-1:0][NUM_FLOW_EVT-1:0] ram_pop,
  input logic [NUM_RAMS-1:0]                   ram_read,
  input hfh_port_cfg_t   [NUM_PORTS-1:0]       regs_port_cfg,
  input logic                                  regs_ul_stop,
  input logic                                  regs_ul_clear,
  input hfh_table_sel_t  [NUM_PORTS-1:0]       regs_ul_table_sel,
  input hfh_table_sel_t  [NUM_PORTS-1:0]       regs_dl_table_sel,
  input logic                                  ul_busy,
  input logic                                  dl_busy,
  input logic                                  ul_resolve_valid,
  input logic                                  ul_resolve_copy,
  input logic                                  dl_resolve_valid,
  input logic                                  dl_resolve_copy,
  input logic                                  ul_switch_request,
  input logic                                  ul_switch_blocked,
  input logic                                  dl_switch_request,
  input logic                                  dl_switch_blocked,
  input hfh_ul_flow_ctl_t [NUM_FLOWS-1:0]      regs_ul_flow_ctl,
  input hfh_dl_flow_ctl_t [NUM_FLOWS-1:0]      regs_dl_flow_ctl,
  input logic                                  ul_file_write,
  input logic            [FLOW_W-1:0]          ul_file_flow,
  input logic                                  dl_file_write,
  input logic            [FLOW_W-1:0]          dl_file_flow,
  input logic                                  ul_format_read,
  input logic                                  cfg_ul_service_req,
  input logic                                  dl_format_read,
  input logic                                  cfg_dl_service_req,
  input logic                                  ul_pick_read,
  input logic            [TABLE_IDX_W-1:0]     dl_resolve_index,
  input logic            [FLOW_W-1:0]          ul_resolve_flow,
  input logic                                  sch_regs_ul_offset_req,
  input logic                                  sch_regs_ul_offset_copy,
  input logic            [FLOW_W-1:0]          sch_regs_ul_offset_flow,
  input logic                                  pl_regs_table_req,
  input logic                                  pl_regs_table_copy,
  input logic            [TABLE_IDX_W-1:0]     pl_regs_table_index
);

  function automatic logic copy_in_use(input hfh_table_sel_t [NUM_PORTS-1:0] sel, input logic copy);
    copy_in_use = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (sel[port].pending || (sel[port].active == copy)) copy_in_use = 1'b1;
    end
  endfunction

  // APB
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    hfh_apb_pready |-> apb_hfh_psel && apb_hfh_penable)
  else $error("PREADY outside an access phase");

  // The port checks use the address and data sampled in the setup phase.
  a_transfer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_hfh_psel && !hfh_apb_pready
    |=> apb_hfh_psel && apb_hfh_penable && $stable(apb_hfh_pwrite) && $stable(apb_hfh_paddr)
        && $stable(apb_hfh_pwdata))
  else $error("APB transfer changed before PREADY");

  a_pready_single :
  assert property (@(posedge clk) disable iff (!rst_n) hfh_apb_pready |=> !hfh_apb_pready)
  else $error("PREADY held for a second cycle");

  // EVENT INPUTS
  for (genvar source = 0; source < NUM_FLOW_EVT; source++) begin : g_flow_source
    a_flow_id :
    assert property (@(posedge clk) disable iff (!rst_n)
      flow_evt[source].valid |-> flow_evt[source].id <= CNT_DL_LOST)
    else $error("flow event source %0d sent an unknown counter", source);

    a_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      event_valid[source] && fifo_full[source] |-> fifo_pop[source])
    else $error("flow event queue %0d overflowed", source);

    a_fifo_pop_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop[source] |-> !fifo_empty[source]);
  end

  // The packetizer raises DEADLINE only with the SENT event of the same message, and
  // SENT only in the cycle after its queue had room.
  a_rider_with_host :
  assert property (@(posedge clk) disable iff (!rst_n)
    flow_evt[RIDER].valid |-> (flow_evt[RIDER].id == CNT_UL_DEADLINE)
                              && flow_evt[RIDER_HOST].valid
                              && (flow_evt[RIDER_HOST].id == CNT_UL_SENT)
                              && (flow_evt[RIDER_HOST].flow == flow_evt[RIDER].flow))
  else $error("DEADLINE event without the SENT event of its message");

  a_host_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    flow_evt[RIDER_HOST].valid |-> $past(flow_evt_ready[RIDER_HOST]))
  else $error("packetizer event raised while its queue had no room");

  // URGENT QUEUES
  // Each RAM pops an urgent queue in every cycle that no flow counter read or
  // clear takes its slot, and an urgent queue never holds more than the backlog
  // that its source's rate and the APB read rate allow.
  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_ram
    a_urgent_served :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((ram_request[ram] & URGENT_SOURCES) != '0) && !ram_read[ram] && !counter_clear
      |-> ((ram_pop[ram] & URGENT_SOURCES) != '0))
    else $error("counter RAM %0d skipped a waiting urgent queue", ram);

    a_one_pop :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ram_pop[ram]))
    else $error("counter RAM %0d popped two queues", ram);
  end

  for (genvar source = 0; source < NUM_FLOW_EVT; source++) begin : g_urgent
    if (URGENT_SOURCES[source]) begin : g_check
      int unsigned backlog;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          backlog <= 0;
        end else if (counter_clear) begin
          backlog <= 0;
        end else begin
          backlog <= backlog + int'(fifo_push[source]) - int'(fifo_pop[source]);
        end
      end

      a_urgent_backlog :
      assert property (@(posedge clk) disable iff (!rst_n)
        backlog <= ((source == RIDER_HOST) ? HOST_BACKLOG : URGENT_BACKLOG))
      else $error("urgent event queue %0d holds %0d events", source, backlog);

      a_urgent_no_drop :
      assert property (@(posedge clk) disable iff (!rst_n) event_valid[source] |-> fifo_push[source])
      else $error("urgent event queue %0d dropped an event", source);
    end
  end

  // COUNT WITHIN THE READ BOUND
  // An event pushed in cycle E must leave its queue by E + 99, so that a read
  // with its first access cycle at E + 100 or later sees it. The push cycles of
  // queued events are kept in a model queue per source.
  localparam int unsigned POP_LIMIT = 99;

  int unsigned checker_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_cycle <= 0;
    end else begin
      checker_cycle <= checker_cycle + 1;
    end
  end

  for (genvar source = 0; source < NUM_FLOW_EVT; source++) begin : g_age
    int unsigned pushed [$];
    int unsigned oldest;

    assign oldest = (pushed.size() == 0) ? checker_cycle : pushed[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pushed.delete();
      end else if (counter_clear) begin
        pushed.delete();
      end else begin
        if (fifo_pop[source] && (pushed.size() != 0)) void'(pushed.pop_front());
        if (fifo_push[source]) pushed.push_back(checker_cycle);
      end
    end

    a_event_age :
    assert property (@(posedge clk) disable iff (!rst_n) checker_cycle - oldest <= POP_LIMIT)
    else $error("flow event queue %0d holds an event from cycle %0d", source, oldest);
  end

  // GLOBAL PENDING COUNTS
  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_pending
    a_pending_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(pending_q[counter]) <= (1 << PENDING_W) - 1 - NUM_GLOBAL_EVT)
    else $error("global counter %0d has %0d pending events", counter, pending_q[counter]);
  end

  // Control-word counters exist only in builds with the tunnel.
  function automatic logic global_id_known(input hfh_global_cnt_e id);
    int unsigned value;
    value = int'(id);
    global_id_known = (value < NUM_GLOBAL_CNT)
                   || (CW_TUNNEL && (value >= GCNT_CW_BASE)
                       && (value < GCNT_CW_BASE + 16 * NUM_PORTS) && (value % 16 < NUM_CW_CNT));
  endfunction

  for (genvar source = 0; source < NUM_GLOBAL_EVT; source++) begin : g_global_source
    a_global_id :
    assert property (@(posedge clk) disable iff (!rst_n)
      global_evt[source].valid |-> global_id_known(global_evt[source].id))
    else $error("global event source %0d sent an unknown counter", source);
  end

  // ENABLED PORTS
  // Rings below the downlink pool and at most 96 units, as the PORT_CTRL checks allow
  int unsigned enabled_units;

  always_comb begin
    enabled_units = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (regs_port_cfg[port].enable) begin
        enabled_units += int'(option_mult(regs_port_cfg[port].option));
      end
    end
  end

  a_units :
  assert property (@(posedge clk) disable iff (!rst_n) enabled_units <= 96)
  else $error("enabled ports carry %0d units", enabled_units);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ring
    int unsigned ring_pages;

    assign ring_pages = (15 * int'(option_mult(regs_port_cfg[port].option))
                         * int'(regs_port_cfg[port].ul_ring_bfs) + PAGE_BYTES - 1) / PAGE_BYTES;

    a_ring_below_pool :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_port_cfg[port].enable |-> int'(regs_port_cfg[port].ul_ring_base) + ring_pages <= 136)
    else $error("port %0d enabled with a ring that reaches the downlink pool", port);
  end

  // DATAPATH RESETS
  a_clear_inside_stop :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ul_clear |-> regs_ul_stop);

  // TABLE SWITCH
  a_ul_request_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) ul_switch_request |-> !ul_switch_blocked);

  a_dl_request_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) dl_switch_request |-> !dl_switch_blocked);

  a_ul_resolve_idle_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ul_resolve_valid |-> !copy_in_use(
      regs_ul_table_sel, ul_resolve_copy
  ))
  else $error("uplink check wrote a copy that a port uses");

  a_dl_resolve_idle_copy :
  assert property (@(posedge clk) disable iff (!rst_n) dl_resolve_valid |-> !copy_in_use(
      regs_dl_table_sel, dl_resolve_copy
  ))
  else $error("downlink check wrote a copy that a port uses");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_ul_flip_in_switch :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        regs_ul_table_sel[port].active
    ) |-> $past(
        ul_busy
    ))
    else $error("uplink port %0d changed copy outside a switch", port);

    a_dl_flip_in_switch :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        regs_dl_table_sel[port].active
    ) |-> $past(
        dl_busy
    ))
    else $error("downlink port %0d changed copy outside a switch", port);
  end

  // FORMAT FILES
  // A flow's broadcast enable is clear in the cycle of a write to its file
  // entries and in the cycle after, so readers never see a format change.
  a_ul_file_write_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    ul_file_write |-> !regs_ul_flow_ctl[ul_file_flow].enable
                      ##1 !regs_ul_flow_ctl[$past(ul_file_flow)].enable)
  else $error("uplink flow %0d file written while readers may use it", ul_file_flow);

  a_dl_file_write_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_file_write |-> !regs_dl_flow_ctl[dl_file_flow].enable
                      ##1 !regs_dl_flow_ctl[$past(dl_file_flow)].enable)
  else $error("downlink flow %0d file written while readers may use it", dl_file_flow);

  a_ul_service_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(ul_format_read && cfg_ul_service_req));

  a_dl_service_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(dl_format_read && cfg_dl_service_req));

  a_ul_service_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !(ul_pick_read && cfg_ul_service_req));

  // Readers use the active or pending copy and the check writes the other one.
  a_ul_offset_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    ul_resolve_valid && sch_regs_ul_offset_req
    |-> {ul_resolve_copy, ul_resolve_flow} != {sch_regs_ul_offset_copy, sch_regs_ul_offset_flow})
  else $error("uplink offset read met the check's write of flow %0d", ul_resolve_flow);

  a_dl_entry_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_resolve_valid && pl_regs_table_req
    |-> {dl_resolve_copy, dl_resolve_index} != {pl_regs_table_copy, pl_regs_table_index})
  else $error("downlink entry read met the check's write of entry %0d", dl_resolve_index);

endmodule

bind hfh_regs hfh_regs_assert #(
  .NUM_FLOW_EVT   (NUM_FLOW_EVT),
  .NUM_GLOBAL_EVT (NUM_GLOBAL_EVT),
  .CW_TUNNEL      (CW_TUNNEL)
) u_regs_assert (
  .clk               (clk),
  .rst_n             (rst_n),
  .apb_hfh_psel      (apb_hfh_psel),
  .apb_hfh_penable   (apb_hfh_penable),
  .apb_hfh_pwrite    (apb_hfh_pwrite),
  .apb_hfh_paddr     (apb_hfh_paddr),
  .apb_hfh_pwdata    (apb_hfh_pwdata),
  .hfh_apb_pready    (hfh_apb_pready),
  .flow_evt          (flow_evt),
  .global_evt        (global_evt),
  .flow_evt_ready    (regs_flow_evt_ready),
  .event_valid       (u_counters.event_valid),
  .fifo_pop          (u_counters.fifo_pop),
  .fifo_full         (u_counters.fifo_full),
  .fifo_empty        (u_counters.fifo_empty),
  .fifo_push         (u_counters.fifo_push),
  .counter_clear     (counter_clear),
  .pending_q         (u_counters.pending_q),
  .ram_request      (u_counters.ram_request),
  .ram_pop          (u_counters.ram_pop),
  .ram_read         (u_counters.ram_read),
  .regs_port_cfg     (regs_port_cfg),
  .regs_ul_stop      (regs_ul_stop),
  .regs_ul_clear     (regs_ul_clear),
  .regs_ul_table_sel (regs_ul_table_sel),
  .regs_dl_table_sel (regs_dl_table_sel),
  .ul_busy           (ul_busy),
  .dl_busy           (dl_busy),
  .ul_resolve_valid  (ul_resolve_valid),
  .ul_resolve_copy   (ul_resolve_copy),
  .dl_resolve_valid  (dl_resolve_valid),
  .dl_resolve_copy   (dl_resolve_copy),
  .ul_switch_request (ul_switch_request),
  .ul_switch_blocked (ul_switch_blocked),
  .dl_switch_request (dl_switch_request),
  .dl_switch_blocked (dl_switch_blocked),
  .regs_ul_flow_ctl        (regs_ul_flow_ctl),
  .regs_dl_flow_ctl        (regs_dl_flow_ctl),
  .ul_file_write           (ul_file_write),
  .ul_file_flow            (ul_file_flow),
  .dl_file_write           (dl_file_write),
  .dl_file_flow            (dl_file_flow),
  .ul_format_read          (ul_format_read),
  .cfg_ul_service_req      (cfg_ul_service_req),
  .dl_format_read          (dl_format_read),
  .cfg_dl_service_req      (cfg_dl_service_req),
  .ul_pick_read            (ul_pick_read),
  .dl_resolve_index        (resolve_index[1]),
  .ul_resolve_flow         (ul_resolve_flow),
  .sch_regs_ul_offset_req  (sch_regs_ul_offset_req),
  .sch_regs_ul_offset_copy (sch_regs_ul_offset_copy),
  .sch_regs_ul_offset_flow (sch_regs_ul_offset_flow),
  .pl_regs_table_req       (pl_regs_table_req),
  .pl_regs_table_copy      (pl_regs_table_copy),
  .pl_regs_table_index     (pl_regs_table_index)
);

// Checks of the uplink reset against the units that carry picked messages, bound into hfh_top.
module hfh_regs_ul_reset_assert (
  input logic clk,
  input logic rst_n,
  input logic regs_ul_stop,
  input logic regs_ul_clear,
  input logic select_valid,
  input logic s1_valid,
  input logic s2_valid,
  input logic s3_valid,
  input logic pick_push,
  input logic sch_dm_pick_valid,
  input logic dm_sch_idle,
  input logic dm_pk_desc_valid,
  input logic pk_regs_idle
);

  logic in_flight;

  assign in_flight = select_valid || s1_valid || s2_valid || s3_valid || sch_dm_pick_valid
                     || !dm_sch_idle || dm_pk_desc_valid || !pk_regs_idle;

  // The stop starts in the cycle after the write, so its fourth cycle is the fourth after it
  a_picks_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_ul_stop && $past(regs_ul_stop) && $past(regs_ul_stop, 2) && $past(regs_ul_stop, 3)
    |-> !pick_push)
  else $error("message picked more than three cycles after UL_RESET was set");

  a_clear_after_picks :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(regs_ul_clear) |-> !in_flight && !pick_push)
  else $error("uplink clear rose with a picked message not yet sent");

endmodule

bind hfh_top hfh_regs_ul_reset_assert u_regs_ul_reset_assert (
  .clk               (clk),
  .rst_n             (rst_n_sync),
  .regs_ul_stop      (regs_ul_stop),
  .regs_ul_clear     (regs_ul_clear),
  .select_valid      (u_tx_scheduler.select_valid),
  .s1_valid          (u_tx_scheduler.s1_valid_q),
  .s2_valid          (u_tx_scheduler.s2_valid_q),
  .s3_valid          (u_tx_scheduler.s3_valid_q),
  .pick_push         (u_tx_scheduler.u_queue.pick_push),
  .sch_dm_pick_valid (sch_dm_pick_valid),
  .dm_sch_idle       (dm_sch_idle),
  .dm_pk_desc_valid  (dm_pk_desc_valid),
  .pk_regs_idle      (pk_regs_idle)
);
