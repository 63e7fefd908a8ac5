// APB register block of the gateway.
module hfh_regs
  import hfh_pkg::*;
#(
  parameter int unsigned NUM_FLOW_EVT = 8,
  parameter int unsigned NUM_GLOBAL_EVT = 12,
  parameter bit          COMPRESSION = 1'b0,  // flows may set COMPRESSED
  parameter bit          CW_TUNNEL = 1'b0,    // control-word registers and counters
  parameter int unsigned FLOWS = NUM_FLOWS    // flows kept in flops, fewer for a reduced layout only
) (
  input  logic                                               clk,
  input  logic                                               rst_n,

  // APB
  input  logic                                               apb_hfh_psel,
  input  logic                                               apb_hfh_penable,
  input  logic                                               apb_hfh_pwrite,
  input  logic             [APB_ADDR_W-1:0]                  apb_hfh_paddr,
  input  logic             [APB_DATA_W-1:0]                  apb_hfh_pwdata,
  output logic             [APB_DATA_W-1:0]                  hfh_apb_prdata,
  output logic                                               hfh_apb_pready,
  output logic                                               hfh_apb_pslverr,
  output logic                                               hfh_irq,

  // CONFIGURATION
  output hfh_eth_cfg_t                                       regs_eth_cfg,
  output hfh_port_cfg_t    [NUM_PORTS-1:0]                   regs_port_cfg,
  output hfh_cw_cfg_t      [NUM_PORTS-1:0]                   regs_cw_cfg,

  // CONTAINER TABLES
  output hfh_table_sel_t   [NUM_PORTS-1:0]                   regs_ul_table_sel,
  output hfh_table_range_t [1:0][NUM_PORTS-1:0]              regs_dl_range,
  output hfh_table_sel_t   [NUM_PORTS-1:0]                   regs_dl_table_sel,

  // UPLINK FLOW READ PORTS
  output hfh_ul_flow_ctl_t [    FLOWS-1:0]                   regs_ul_flow_ctl,
  input  logic             [UL_FMT_READERS-1:0]              sch_regs_ul_fmt_req,
  input  logic             [UL_FMT_READERS-1:0][FLOW_W-1:0]  sch_regs_ul_fmt_flow,
  output hfh_ul_flow_fmt_t [UL_FMT_READERS-1:0]              regs_sch_ul_fmt,
  input  logic                                               sch_regs_ul_offset_req,
  input  logic                                               sch_regs_ul_offset_copy,
  input  logic             [FLOW_W-1:0]                      sch_regs_ul_offset_flow,
  output hfh_ul_flow_offset_t                                regs_sch_ul_offset,

  // DOWNLINK FLOW READ PORTS
  output hfh_dl_flow_ctl_t [    FLOWS-1:0]                   regs_dl_flow_ctl,
  input  logic             [DL_FMT_READERS-1:0]              dl_regs_fmt_req,
  input  logic             [DL_FMT_READERS-1:0][FLOW_W-1:0]  dl_regs_fmt_flow,
  output hfh_dl_flow_fmt_t [DL_FMT_READERS-1:0]              regs_dl_fmt,
  output logic             [    FLOWS-1:0][MAP_W-1:0]        regs_dl_map_base,
  input  logic                                               pl_regs_table_req,
  input  logic                                               pl_regs_table_copy,
  input  logic             [TABLE_IDX_W-1:0]                 pl_regs_table_index,
  output hfh_table_entry_t                                   regs_pl_table_entry,

  // DATAPATH RESETS
  output logic                                               regs_ul_stop,
  output logic                                               regs_ul_clear,
  output logic                                               regs_dl_clear,
  input  logic                                               sch_regs_pick_valid,  // queue not empty
  input  logic                                               dm_regs_idle,
  input  logic                                               dm_regs_desc_valid,   // at the packetizer
  input  logic                                               pk_regs_idle,

  // STATUS INPUTS
  input  logic                                               pb_regs_busy,
  input  logic             [    FLOWS-1:0]                   pb_regs_flow_busy,
  input  logic             [PAGE_W:0]                        pb_regs_free_pages,
  input  logic             [NUM_PORTS-1:0]                   fr_regs_rf_start,
  input  logic             [NUM_PORTS-1:0][RFN_W-1:0]        fr_regs_rfn,
  input  logic             [NUM_PORTS-1:0]                   fr_regs_in_sync,
  input  hfh_port_time_t   [NUM_PORTS-1:0]                   tim_tx_port_time,

  // EVENTS
  input  hfh_flow_evt_t    [NUM_FLOW_EVT-1:0]                flow_evt,
  output logic             [NUM_FLOW_EVT-1:0]                regs_flow_evt_ready,
  input  hfh_global_evt_t  [NUM_GLOBAL_EVT-1:0]              global_evt
);

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4846_0100;
  localparam int unsigned NUM_ERR = NUM_GLOBAL_CNT + 7;
  localparam logic [NUM_ERR-1:0] IRQ_MASK_RESET = '1;
  localparam int unsigned IDLE_LIMIT = 2 * BF_CYCLES;

  // GLOBAL REGISTER OFFSETS
  localparam logic [3:0] REG_ID = 4'd0;
  localparam logic [3:0] REG_CTRL = 4'd1;
  localparam logic [3:0] REG_STATUS = 4'd2;
  localparam logic [3:0] REG_FREE_PAGES = 4'd3;
  localparam logic [3:0] REG_ERR_STATUS = 4'd4;
  localparam logic [3:0] REG_IRQ_MASK = 4'd5;
  localparam logic [3:0] REG_TABLE_STATUS = 4'd6;
  localparam logic [3:0] REG_UL_CHECK = 4'd7;
  localparam logic [3:0] REG_DL_CHECK = 4'd8;

  // CTRL BITS
  localparam int unsigned CTRL_UL_RESET = 0;
  localparam int unsigned CTRL_DL_RESET = 1;
  localparam int unsigned CTRL_CNT_CLEAR = 4;
  localparam int unsigned CTRL_UL_SWITCH = 8;
  localparam int unsigned CTRL_DL_SWITCH = 9;

  // APB ACCESS
  logic                  pready_q;
  logic                  pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  slow_wait_q;  // flow counter or table entry read in a RAM
  logic                  bus_setup;
  logic                  access;
  logic                  bus_write;
  logic                  bus_read;

  assign bus_setup = apb_hfh_psel && !apb_hfh_penable;
  assign access    = apb_hfh_psel && apb_hfh_penable && !pready_q && !slow_wait_q;
  assign bus_write = access && apb_hfh_pwrite;
  assign bus_read  = access && !apb_hfh_pwrite;

  // GLOBAL DECODE
  logic       global_sel;
  logic [3:0] global_reg;

  assign global_reg = apb_hfh_paddr[5:2];
  assign global_sel = (apb_hfh_paddr[15:6] == '0) && (apb_hfh_paddr[1:0] == 2'b00)
                   && (global_reg <= REG_DL_CHECK);

  // SUBMODULE RESPONSES
  logic                  cfg_hit;
  logic                  cfg_error;
  logic [APB_DATA_W-1:0] cfg_rdata;
  logic [1:0]            port_rule;
  logic [PORT_W-1:0]     port_rule_index;
  logic                  ul_table_hit;
  logic                  ul_table_error;
  logic [APB_DATA_W-1:0] ul_table_rdata;
  logic                  ul_entry_slow;
  logic                  ul_entry_valid;
  logic [APB_DATA_W-1:0] ul_entry_rdata;
  logic                  dl_table_hit;
  logic                  dl_table_error;
  logic [APB_DATA_W-1:0] dl_table_rdata;
  logic                  dl_entry_slow;
  logic                  dl_entry_valid;
  logic [APB_DATA_W-1:0] dl_entry_rdata;
  logic                  cnt_hit;
  logic                  cnt_read_valid;
  logic [COUNTER_W-1:0]  cnt_read_data;
  logic                  ul_switch_blocked;
  logic                  dl_switch_blocked;
  logic                  flow_hit;
  logic                  flow_done;
  logic                  flow_error;
  logic [APB_DATA_W-1:0] flow_rdata;
  logic [1:0]            flow_rule;
  logic [FLOW_W-1:0]     flow_rule_index;
  logic                  flow_rule_dl;

  // FLOW FORMAT PORTS
  logic                             ul_format_read;
  logic [FLOW_W-1:0]                ul_format_flow;
  logic                             dl_format_read;
  logic [FLOW_W-1:0]                dl_format_flow;
  logic                             ul_pick_read;  // scheduler pick holds the service copy
  logic                             cfg_ul_service_busy;
  logic                             cfg_ul_service_req;
  logic [FLOW_W-1:0]                cfg_ul_service_flow;
  logic                             cfg_dl_service_req;
  logic [FLOW_W-1:0]                cfg_dl_service_flow;
  hfh_ul_flow_fmt_t                 ul_service_fmt;
  hfh_dl_flow_fmt_t                 dl_service_fmt;
  logic                             ul_file_write;
  logic [FLOW_W-1:0]                ul_file_flow;
  hfh_ul_flow_fmt_t                 ul_file_fmt;
  logic                             dl_file_write;
  logic [FLOW_W-1:0]                dl_file_flow;
  hfh_dl_flow_fmt_t                 dl_file_fmt;
  hfh_ul_flow_ctl_t [    FLOWS-1:0] ul_flow_ctl;
  hfh_dl_flow_ctl_t [    FLOWS-1:0] dl_flow_ctl;

  // GLOBAL WRITE CHECK
  logic global_error;

  always_comb begin
    case (global_reg)
      REG_CTRL: begin
        global_error = (apb_hfh_pwdata[CTRL_UL_SWITCH] && ul_switch_blocked)
                    || (apb_hfh_pwdata[CTRL_DL_SWITCH] && dl_switch_blocked);
      end
      REG_ERR_STATUS, REG_IRQ_MASK: global_error = 1'b0;
      default: global_error = 1'b1;
    endcase
  end

  logic hit;
  logic write_error;
  logic global_write;

  assign hit = global_sel || cfg_hit || flow_hit || ul_table_hit || dl_table_hit || cnt_hit;
  assign write_error = (global_sel && global_error) || cfg_error
                    || (ul_table_hit && ul_table_error) || (dl_table_hit && dl_table_error)
                    || cnt_hit;
  assign global_write = bus_write && global_sel && !global_error;

  // CONTROL
  logic ul_reset_q;
  logic dl_reset_q;
  localparam logic [1:0] UL_PICK_STAGES = 2'd3;  // selection to pick queue
  logic [1:0] ul_stop_age_q;  // cycles of stop before this one, held at UL_PICK_STAGES
  logic ul_path_idle_q;
  logic ul_idle_seen_q;
  logic ctrl_write;
  logic ul_reset_next;
  logic counter_clear;
  logic ul_switch_request;
  logic dl_switch_request;

  assign ctrl_write        = global_write && (global_reg == REG_CTRL);
  assign ul_reset_next     = ctrl_write ? apb_hfh_pwdata[CTRL_UL_RESET] : ul_reset_q;
  assign counter_clear     = ctrl_write && apb_hfh_pwdata[CTRL_CNT_CLEAR];
  assign ul_switch_request = ctrl_write && apb_hfh_pwdata[CTRL_UL_SWITCH];
  assign dl_switch_request = ctrl_write && apb_hfh_pwdata[CTRL_DL_SWITCH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_reset_q <= 1'b0;
      dl_reset_q <= 1'b0;
    end else if (ctrl_write) begin
      ul_reset_q <= apb_hfh_pwdata[CTRL_UL_RESET];
      dl_reset_q <= apb_hfh_pwdata[CTRL_DL_RESET];
    end
  end

  // UPLINK CLEAR
  // The scheduler can still push a pick into its queue in the third cycle of the stop. From
  // the fourth on, every picked message is in the queue, the demapper, the descriptor stage
  // or the packetizer and nothing new enters, so one sample of all four empty allows the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_stop_age_q  <= '0;
      ul_path_idle_q <= 1'b0;
      ul_idle_seen_q <= 1'b0;
    end else begin
      if (!ul_reset_q) begin
        ul_stop_age_q <= '0;
      end else if (ul_stop_age_q != UL_PICK_STAGES) begin
        ul_stop_age_q <= ul_stop_age_q + 2'd1;
      end
      ul_path_idle_q <= ul_reset_q && (ul_stop_age_q == UL_PICK_STAGES) && !sch_regs_pick_valid
                        && dm_regs_idle && !dm_regs_desc_valid && pk_regs_idle;
      ul_idle_seen_q <= ul_reset_next && (ul_idle_seen_q || (ul_reset_q && ul_path_idle_q));
    end
  end

  assign regs_ul_stop  = ul_reset_q;
  assign regs_ul_clear = ul_idle_seen_q;
  assign regs_dl_clear = dl_reset_q;

  // CONFIGURATION
  hfh_regs_config #(
    .CW_TUNNEL (CW_TUNNEL)
  ) u_config (
    .clk               (clk),
    .rst_n             (rst_n),
    .bus_setup         (bus_setup),
    .bus_write         (bus_write),
    .bus_addr          (apb_hfh_paddr),
    .bus_wdata         (apb_hfh_pwdata),
    .cfg_hit           (cfg_hit),
    .cfg_error         (cfg_error),
    .cfg_rdata         (cfg_rdata),
    .port_rule         (port_rule),
    .port_rule_index   (port_rule_index),
    .regs_eth_cfg      (regs_eth_cfg),
    .regs_port_cfg     (regs_port_cfg),
    .regs_cw_cfg       (regs_cw_cfg)
  );

  // FLOW REGISTERS
  hfh_regs_flow #(
    .COMPRESSION (COMPRESSION),
    .FLOWS       (FLOWS)
  ) u_flow (
    .clk               (clk),
    .rst_n             (rst_n),
    .bus_write         (bus_write),
    .bus_read          (bus_read),
    .bus_addr          (apb_hfh_paddr),
    .bus_wdata         (apb_hfh_pwdata),
    .flow_hit          (flow_hit),
    .flow_done         (flow_done),
    .flow_error        (flow_error),
    .flow_rdata        (flow_rdata),
    .flow_rule         (flow_rule),
    .flow_rule_index   (flow_rule_index),
    .flow_rule_dl      (flow_rule_dl),
    .ul_service_busy   (cfg_ul_service_busy),
    .ul_service_req    (cfg_ul_service_req),
    .ul_service_flow   (cfg_ul_service_flow),
    .ul_service_fmt    (ul_service_fmt),
    .dl_service_busy   (dl_format_read),
    .dl_service_req    (cfg_dl_service_req),
    .dl_service_flow   (cfg_dl_service_flow),
    .dl_service_fmt    (dl_service_fmt),
    .ul_file_write     (ul_file_write),
    .ul_file_flow      (ul_file_flow),
    .ul_file_fmt       (ul_file_fmt),
    .dl_file_write     (dl_file_write),
    .dl_file_flow      (dl_file_flow),
    .dl_file_fmt       (dl_file_fmt),
    .pb_regs_flow_busy (pb_regs_flow_busy),
    .ul_flow_ctl       (ul_flow_ctl),
    .dl_flow_ctl       (dl_flow_ctl),
    .regs_ul_flow_ctl  (regs_ul_flow_ctl),
    .regs_dl_flow_ctl  (regs_dl_flow_ctl),
    .regs_dl_map_base  (regs_dl_map_base)
  );

  // FORMAT FILES
  // The table check reads a format at most every fourth cycle and goes first.
  // On the uplink both wait while the scheduler's pick reads the copy they
  // share.
  logic                ul_service_req;
  logic [FLOW_W-1:0]   ul_service_flow;
  logic                dl_service_req;
  logic [FLOW_W-1:0]   dl_service_flow;

  assign ul_service_req  = ul_format_read || cfg_ul_service_req;
  assign cfg_ul_service_busy = ul_format_read || ul_pick_read;
  assign ul_service_flow = ul_format_read ? ul_format_flow : cfg_ul_service_flow;
  assign dl_service_req  = dl_format_read || cfg_dl_service_req;
  assign dl_service_flow = dl_format_read ? dl_format_flow : cfg_dl_service_flow;

  hfh_regs_flow_files #(
    .FLOWS (FLOWS)
  ) u_files (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ul_write             (ul_file_write),
    .ul_write_flow        (ul_file_flow),
    .ul_write_fmt         (ul_file_fmt),
    .dl_write             (dl_file_write),
    .dl_write_flow        (dl_file_flow),
    .dl_write_fmt         (dl_file_fmt),
    .ul_service_req       (ul_service_req),
    .ul_service_flow      (ul_service_flow),
    .ul_service_fmt       (ul_service_fmt),
    .ul_service_busy      (ul_pick_read),
    .dl_service_req       (dl_service_req),
    .dl_service_flow      (dl_service_flow),
    .dl_service_fmt       (dl_service_fmt),
    .sch_regs_ul_fmt_req  (sch_regs_ul_fmt_req),
    .sch_regs_ul_fmt_flow (sch_regs_ul_fmt_flow),
    .regs_sch_ul_fmt      (regs_sch_ul_fmt),
    .dl_regs_fmt_req      (dl_regs_fmt_req),
    .dl_regs_fmt_flow     (dl_regs_fmt_flow),
    .regs_dl_fmt          (regs_dl_fmt),
    .dl_map_base          (regs_dl_map_base)
  );

  // FORMATS SEEN BY THE TABLE CHECKS
  logic [    FLOWS-1:0]               ul_flow_enable;
  logic [    FLOWS-1:0][PORT_W-1:0]   ul_flow_port;
  logic [    FLOWS-1:0][NLOG_W-1:0]   ul_flow_n_log2;
  logic [    FLOWS-1:0]               dl_flow_enable;
  logic [    FLOWS-1:0][PORT_W-1:0]   dl_flow_port;
  logic [    FLOWS-1:0][NLOG_W-1:0]   dl_flow_n_log2;
  logic [NUM_PORTS-1:0][OPTION_W-1:0] port_option;

  always_comb begin
    for (int unsigned f = 0; f < FLOWS; f++) begin
      ul_flow_enable[f] = ul_flow_ctl[f].enable;
      ul_flow_port[f]   = ul_flow_ctl[f].port;
      ul_flow_n_log2[f] = ul_flow_ctl[f].n_log2;
      dl_flow_enable[f] = dl_flow_ctl[f].enable;
      dl_flow_port[f]   = dl_flow_ctl[f].port;
      dl_flow_n_log2[f] = dl_flow_ctl[f].n_log2;
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_option[port] = regs_port_cfg[port].option;
    end
  end

  // RADIO FRAME BOUNDARIES
  logic [NUM_PORTS-1:0]                ul_boundary;
  logic [NUM_PORTS-1:0][RFN_LOW_W-1:0] ul_boundary_rfn;
  logic [NUM_PORTS-1:0]                ul_idle;
  logic [NUM_PORTS-1:0]                dl_boundary;
  logic [NUM_PORTS-1:0][RFN_LOW_W-1:0] dl_boundary_rfn;
  logic [NUM_PORTS-1:0]                dl_idle;
  logic [NUM_PORTS-1:0][7:0]           dl_quiet_q;  // cycles since the last transmit BF start

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_boundary
    assign ul_boundary[port]     = fr_regs_rf_start[port];
    assign ul_boundary_rfn[port] = fr_regs_rfn[port][RFN_LOW_W-1:0];
    assign ul_idle[port]         = !regs_port_cfg[port].enable || !fr_regs_in_sync[port];

    // The playout prepares BFs ahead, so the new copy takes the radio frame after the flip.
    assign dl_boundary[port]     = tim_tx_port_time[port].bf_start
                                && (tim_tx_port_time[port].z == '0)
                                && (tim_tx_port_time[port].x == '0);
    assign dl_boundary_rfn[port] = tim_tx_port_time[port].rfn[RFN_LOW_W-1:0] + RFN_LOW_W'(1'b1);
    assign dl_idle[port]         = !regs_port_cfg[port].enable
                                || (dl_quiet_q[port] >= 8'(IDLE_LIMIT));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dl_quiet_q[port] <= 8'(IDLE_LIMIT);
      end else if (tim_tx_port_time[port].bf_start) begin
        dl_quiet_q[port] <= '0;
      end else if (dl_quiet_q[port] < 8'(IDLE_LIMIT)) begin
        dl_quiet_q[port] <= dl_quiet_q[port] + 8'd1;
      end
    end
  end

  // Check results per direction. The uplink keeps its offsets by flow instead
  // of by entry, and the downlink entries need no clearing before a check.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][TABLE_IDX_W-1:0] resolve_index;  // uplink, downlink
  logic [1:0]                  resolve_begin;
  /* verilator lint_on UNUSEDSIGNAL */

  // UPLINK TABLE
  logic                                           ul_copy;
  logic                                           ul_busy;
  logic                                           ul_done;
  logic                                           ul_refused;
  logic [3:0]                                     ul_rule;
  logic [TABLE_IDX_W-1:0]                         ul_index;
  logic                                           ul_refused_event;
  logic                                           ul_switched_event;
  logic [1:0][NUM_PORTS-1:0][TABLE_IDX_W-1:0]     ul_range_first;
  logic [1:0][NUM_PORTS-1:0][TABLE_CNT_W-1:0]     ul_range_count;
  logic [1:0][NUM_PORTS-1:0]                      ul_range_flexible;
  logic                                           ul_resolve_valid;
  logic                                           ul_resolve_copy;
  logic [FLOW_W-1:0]                              ul_resolve_flow;
  logic [IQ_BIT_W-1:0]                            ul_resolve_offset;

  hfh_regs_table #(
    .BASE  (16'h4000),
    .FLOWS (FLOWS)
  ) u_ul_table (
    .clk               (clk),
    .rst_n             (rst_n),
    .bus_write         (bus_write),
    .bus_read          (bus_read),
    .bus_addr          (apb_hfh_paddr),
    .bus_wdata         (apb_hfh_pwdata),
    .table_hit         (ul_table_hit),
    .table_error       (ul_table_error),
    .entry_slow        (ul_entry_slow),
    .entry_read_valid  (ul_entry_valid),
    .entry_read_data   (ul_entry_rdata),
    .switch_request    (ul_switch_request),
    .switch_blocked    (ul_switch_blocked),
    .flow_enable       (ul_flow_enable),
    .flow_port         (ul_flow_port),
    .flow_n_log2       (ul_flow_n_log2),
    .format_read       (ul_format_read),
    .format_flow       (ul_format_flow),
    .format_width      (ul_service_fmt.width),
    .format_samples    (ul_service_fmt.samples),
    .format_stall      (ul_pick_read),
    .port_option       (port_option),
    .port_boundary     (ul_boundary),
    .port_boundary_rfn (ul_boundary_rfn),
    .port_idle         (ul_idle),
    .table_sel         (regs_ul_table_sel),
    .status_copy       (ul_copy),
    .status_busy       (ul_busy),
    .status_done       (ul_done),
    .status_refused    (ul_refused),
    .status_rule       (ul_rule),
    .status_index      (ul_index),
    .refused_event     (ul_refused_event),
    .switched_event    (ul_switched_event),
    .range_first       (ul_range_first),
    .range_count       (ul_range_count),
    .range_flexible    (ul_range_flexible),
    .resolve_valid     (ul_resolve_valid),
    .resolve_copy      (ul_resolve_copy),
    .resolve_index     (resolve_index[0]),
    .resolve_flow      (ul_resolve_flow),
    .resolve_offset    (ul_resolve_offset),
    .resolve_begin     (resolve_begin[0])
  );

  // UPLINK OFFSET FILE
  // Offsets of both copies by copy and flow, read by the scheduler at the
  // pick. The check writes only the copy that no port uses, so a read never
  // meets a write on one entry. The mapped flags stay in flops because a new
  // check clears them all at once.
  logic [1:0][    FLOWS-1:0] ul_mapped_q;
  logic                      ul_offset_mapped_q;
  logic [IQ_BIT_W-1:0]       ul_offset_data;

  for (genvar copy = 0; copy < 2; copy++) begin : g_ul_mapped
    for (genvar f = 0; f < FLOWS; f++) begin : g_flow
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ul_mapped_q[copy][f] <= 1'b0;
        end else if (resolve_begin[0] && (ul_resolve_copy == 1'(unsigned'(copy)))) begin
          ul_mapped_q[copy][f] <= 1'b0;
        end else if (ul_resolve_valid && (ul_resolve_copy == 1'(unsigned'(copy)))
                     && (ul_resolve_flow == FLOW_W'(unsigned'(f)))) begin
          ul_mapped_q[copy][f] <= 1'b1;
        end
      end
    end
  end

  hfh_ram_1r1w #(
    .WIDTH (IQ_BIT_W),
    .DEPTH (2 * NUM_FLOWS),
    .MACRO (1'b1)
  ) u_ul_offsets (
    .clk     (clk),
    .rd_req  (sch_regs_ul_offset_req),
    .rd_addr ({sch_regs_ul_offset_copy, sch_regs_ul_offset_flow}),
    .rd_data (ul_offset_data),
    .wr_req  (ul_resolve_valid),
    .wr_addr ({ul_resolve_copy, ul_resolve_flow}),
    .wr_data (ul_resolve_offset)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_offset_mapped_q <= 1'b0;
    end else if (sch_regs_ul_offset_req) begin
      ul_offset_mapped_q <= ul_mapped_q[sch_regs_ul_offset_copy][sch_regs_ul_offset_flow];
    end
  end

  assign regs_sch_ul_offset.mapped = ul_offset_mapped_q;
  assign regs_sch_ul_offset.offset = ul_offset_mapped_q ? ul_offset_data : '0;

  // DOWNLINK TABLE
  logic                                           dl_copy;
  logic                                           dl_busy;
  logic                                           dl_done;
  logic                                           dl_refused;
  logic [3:0]                                     dl_rule;
  logic [TABLE_IDX_W-1:0]                         dl_index;
  logic                                           dl_refused_event;
  logic                                           dl_switched_event;
  logic [1:0][NUM_PORTS-1:0][TABLE_IDX_W-1:0]     dl_range_first;
  logic [1:0][NUM_PORTS-1:0][TABLE_CNT_W-1:0]     dl_range_count;
  logic [1:0][NUM_PORTS-1:0]                      dl_range_flexible;
  logic                                           dl_resolve_valid;
  logic                                           dl_resolve_copy;
  logic [FLOW_W-1:0]                              dl_resolve_flow;
  logic [IQ_BIT_W-1:0]                            dl_resolve_offset;

  hfh_regs_table #(
    .BASE  (16'h4800),
    .FLOWS (FLOWS)
  ) u_dl_table (
    .clk               (clk),
    .rst_n             (rst_n),
    .bus_write         (bus_write),
    .bus_read          (bus_read),
    .bus_addr          (apb_hfh_paddr),
    .bus_wdata         (apb_hfh_pwdata),
    .table_hit         (dl_table_hit),
    .table_error       (dl_table_error),
    .entry_slow        (dl_entry_slow),
    .entry_read_valid  (dl_entry_valid),
    .entry_read_data   (dl_entry_rdata),
    .switch_request    (dl_switch_request),
    .switch_blocked    (dl_switch_blocked),
    .flow_enable       (dl_flow_enable),
    .flow_port         (dl_flow_port),
    .flow_n_log2       (dl_flow_n_log2),
    .format_read       (dl_format_read),
    .format_flow       (dl_format_flow),
    .format_width      (dl_service_fmt.width),
    .format_samples    (dl_service_fmt.samples),
    .format_stall      (1'b0),
    .port_option       (port_option),
    .port_boundary     (dl_boundary),
    .port_boundary_rfn (dl_boundary_rfn),
    .port_idle         (dl_idle),
    .table_sel         (regs_dl_table_sel),
    .status_copy       (dl_copy),
    .status_busy       (dl_busy),
    .status_done       (dl_done),
    .status_refused    (dl_refused),
    .status_rule       (dl_rule),
    .status_index      (dl_index),
    .refused_event     (dl_refused_event),
    .switched_event    (dl_switched_event),
    .range_first       (dl_range_first),
    .range_count       (dl_range_count),
    .range_flexible    (dl_range_flexible),
    .resolve_valid     (dl_resolve_valid),
    .resolve_copy      (dl_resolve_copy),
    .resolve_index     (resolve_index[1]),
    .resolve_flow      (dl_resolve_flow),
    .resolve_offset    (dl_resolve_offset),
    .resolve_begin     (resolve_begin[1])
  );

  // DOWNLINK ENTRY FILE
  // Checked entries of both copies, read by the playout walker. Entries outside
  // the port ranges hold whatever an earlier check left there.
  hfh_ram_1r1w #(
    .WIDTH ($bits(hfh_table_entry_t)),
    .DEPTH (2 * TABLE_ENTRIES),
    .MACRO (1'b1)
  ) u_dl_entries (
    .clk     (clk),
    .rd_req  (pl_regs_table_req),
    .rd_addr ({pl_regs_table_copy, pl_regs_table_index}),
    .rd_data (regs_pl_table_entry),
    .wr_req  (dl_resolve_valid),
    .wr_addr ({dl_resolve_copy, resolve_index[1]}),
    .wr_data ({dl_resolve_flow, dl_resolve_offset})
  );

  for (genvar copy = 0; copy < 2; copy++) begin : g_dl_copy
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_dl_range
      assign regs_dl_range[copy][port].first = dl_range_first[copy][port];
      assign regs_dl_range[copy][port].count = dl_range_count[copy][port];
    end
  end

  // TABLE READ DATA
  // Ranges read at once, entries come from the table RAMs.
  function automatic logic [APB_DATA_W-1:0] range_read(
      input logic copy, input logic [PORT_W-1:0] port,
      input logic [1:0][NUM_PORTS-1:0][TABLE_IDX_W-1:0] firsts,
      input logic [1:0][NUM_PORTS-1:0][TABLE_CNT_W-1:0] counts,
      input logic [1:0][NUM_PORTS-1:0] flexible);
    range_read                    = '0;
    range_read[TABLE_IDX_W-1:0]   = firsts[copy][port];
    range_read[8+:TABLE_CNT_W]    = counts[copy][port];
    range_read[16]                = flexible[copy][port];
  endfunction

  logic              table_copy;
  logic [PORT_W-1:0] table_port;

  assign table_copy = apb_hfh_paddr[10];
  assign table_port = apb_hfh_paddr[3:2];

  assign ul_table_rdata = (ul_table_hit && !ul_entry_slow)
                        ? range_read(table_copy, table_port, ul_range_first, ul_range_count,
                                     ul_range_flexible) : '0;
  assign dl_table_rdata = (dl_table_hit && !dl_entry_slow)
                        ? range_read(table_copy, table_port, dl_range_first, dl_range_count,
                                     dl_range_flexible) : '0;

  // COUNTERS
  logic [NUM_GLOBAL_CNT-1:0] global_seen;
  logic                      ul_flow_error;
  logic                      dl_flow_error;
  logic                      cw_dl_error;

  hfh_regs_counters #(
    .NUM_FLOW_EVT   (NUM_FLOW_EVT),
    .NUM_GLOBAL_EVT (NUM_GLOBAL_EVT),
    .CW_TUNNEL      (CW_TUNNEL)
  ) u_counters (
    .clk            (clk),
    .rst_n          (rst_n),
    .bus_read       (bus_read),
    .bus_addr       (apb_hfh_paddr),
    .cnt_hit        (cnt_hit),
    .cnt_read_valid (cnt_read_valid),
    .cnt_read_data  (cnt_read_data),
    .counter_clear  (counter_clear),
    .flow_evt       (flow_evt),
    .flow_evt_ready (regs_flow_evt_ready),
    .global_evt     (global_evt),
    .global_seen    (global_seen),
    .ul_flow_error  (ul_flow_error),
    .dl_flow_error  (dl_flow_error),
    .cw_dl_error    (cw_dl_error)
  );

  // ERRORS AND INTERRUPT
  logic [NUM_ERR-1:0] err_status_q;
  logic [NUM_ERR-1:0] irq_mask_q;
  logic [NUM_ERR-1:0] err_set;
  logic [NUM_ERR-1:0] err_clear;

  assign err_set = {cw_dl_error, dl_switched_event, ul_switched_event, dl_refused_event,
                    ul_refused_event, dl_flow_error, ul_flow_error, global_seen};
  assign err_clear = (global_write && (global_reg == REG_ERR_STATUS))
                   ? apb_hfh_pwdata[NUM_ERR-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
      irq_mask_q   <= IRQ_MASK_RESET;
      hfh_irq      <= 1'b0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear) | err_set;
      if (global_write && (global_reg == REG_IRQ_MASK)) begin
        irq_mask_q <= apb_hfh_pwdata[NUM_ERR-1:0];
      end
      hfh_irq <= |(err_status_q & ~irq_mask_q);
    end
  end

  // GLOBAL READ DATA
  logic [APB_DATA_W-1:0] global_rdata;

  always_comb begin
    global_rdata = '0;
    case (global_reg)
      REG_ID: global_rdata = ID_VALUE;
      REG_CTRL: begin
        global_rdata[CTRL_UL_RESET] = ul_reset_q;
        global_rdata[CTRL_DL_RESET] = dl_reset_q;
      end
      REG_STATUS: begin
        global_rdata[0] = pb_regs_busy;
        global_rdata[1] = regs_ul_clear;
        global_rdata[5:4] = port_rule;
        global_rdata[8+:PORT_W] = port_rule_index;
        global_rdata[13:12] = flow_rule;
        global_rdata[16+:FLOW_W] = flow_rule_index;
        global_rdata[23] = flow_rule_dl;
      end
      REG_FREE_PAGES:   global_rdata[PAGE_W:0] = pb_regs_free_pages;
      REG_ERR_STATUS:   global_rdata[NUM_ERR-1:0] = err_status_q;
      REG_IRQ_MASK:     global_rdata[NUM_ERR-1:0] = irq_mask_q;
      REG_TABLE_STATUS: begin
        global_rdata[0]     = ul_copy;
        global_rdata[1]     = ul_busy;
        global_rdata[2]     = ul_done;
        global_rdata[3]     = ul_refused;
        global_rdata[16]    = dl_copy;
        global_rdata[17]    = dl_busy;
        global_rdata[18]    = dl_done;
        global_rdata[19]    = dl_refused;
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          global_rdata[4+port]  = regs_ul_table_sel[port].active;
          global_rdata[8+port]  = regs_ul_table_sel[port].pending;
          global_rdata[20+port] = regs_dl_table_sel[port].active;
          global_rdata[24+port] = regs_dl_table_sel[port].pending;
        end
      end
      REG_UL_CHECK: begin
        global_rdata[3:0]                = ul_rule;
        global_rdata[8+:TABLE_IDX_W]     = ul_index;
      end
      REG_DL_CHECK: begin
        global_rdata[3:0]                = dl_rule;
        global_rdata[8+:TABLE_IDX_W]     = dl_index;
      end
      default: global_rdata = '0;
    endcase
  end

  // APB RESPONSE
  logic [APB_DATA_W-1:0] read_data;

  assign read_data = (global_sel ? global_rdata : '0) | cfg_rdata | ul_table_rdata
                   | dl_table_rdata;

  logic                  slow_read;
  logic                  slow_valid;
  logic [APB_DATA_W-1:0] slow_data;

  assign slow_read  = cnt_hit || ul_entry_slow || dl_entry_slow;
  assign slow_valid = cnt_read_valid || ul_entry_valid || dl_entry_valid || flow_done;
  assign slow_data  = (cnt_read_valid ? cnt_read_data : '0)
                    | (ul_entry_valid ? ul_entry_rdata : '0)
                    | (dl_entry_valid ? dl_entry_rdata : '0)
                    | (flow_done ? flow_rdata : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
      slow_wait_q <= 1'b0;
    end else begin
      pready_q <= 1'b0;
      if (slow_wait_q) begin
        if (slow_valid) begin
          slow_wait_q <= 1'b0;
          pready_q    <= 1'b1;
          pslverr_q   <= flow_error;
          prdata_q    <= slow_data;
        end
      end else if ((bus_read && slow_read) || (access && flow_hit)) begin
        slow_wait_q <= 1'b1;
      end else if (access) begin
        pready_q  <= 1'b1;
        pslverr_q <= !hit || (apb_hfh_pwrite && write_error);
        prdata_q  <= (!hit || apb_hfh_pwrite) ? '0 : read_data;
      end
    end
  end

  assign hfh_apb_pready  = pready_q;
  assign hfh_apb_pslverr = pslverr_q;
  assign hfh_apb_prdata  = prdata_q;

endmodule
