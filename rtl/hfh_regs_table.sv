// Two copies of one direction's container table with their switch state.
module hfh_regs_table
  import hfh_pkg::*;
#(
  parameter logic [APB_ADDR_W-1:0] BASE        = 16'h4000,
  parameter bit                    KEY_BY_FLOW = 1'b1  // resolved entries keyed by flow, else by index
) (
  input  logic                                          clk,
  input  logic                                          rst_n,

  // REGISTER BUS
  input  logic                                          bus_write,
  input  logic [APB_ADDR_W-1:0]                         bus_addr,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [APB_DATA_W-1:0]                         bus_wdata,  // reserved bits ignored
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                          table_hit,
  output logic                                          table_error,

  // SWITCH REQUEST
  input  logic                                          switch_request,
  output logic                                          switch_blocked,

  // FORMATS FOR THE CHECK
  input  logic [NUM_FLOWS-1:0]                          flow_enable,
  input  logic [NUM_FLOWS-1:0][PORT_W-1:0]              flow_port,
  input  logic [NUM_FLOWS-1:0][WIDTH_W-1:0]             flow_width,
  input  logic [NUM_FLOWS-1:0][SAMPLES_W-1:0]           flow_samples,
  input  logic [NUM_FLOWS-1:0][NLOG_W-1:0]              flow_n_log2,
  input  logic [NUM_PORTS-1:0][OPTION_W-1:0]            port_option,

  // PORT BOUNDARIES
  input  logic [NUM_PORTS-1:0]                          port_boundary,
  input  logic [NUM_PORTS-1:0][RFN_LOW_W-1:0]           port_boundary_rfn,
  input  logic [NUM_PORTS-1:0]                          port_idle,

  // SELECTION AND STATUS
  output hfh_table_sel_t [NUM_PORTS-1:0]                table_sel,
  output logic                                          status_copy,
  output logic                                          status_busy,
  output logic                                          status_done,
  output logic                                          status_refused,
  output logic [3:0]                                    status_rule,
  output logic [TABLE_IDX_W-1:0]                        status_index,
  output logic                                          refused_event,
  output logic                                          switched_event,

  // TABLE CONTENTS
  output logic [1:0][TABLE_ENTRIES-1:0][FLOW_W-1:0]     table_flow,
  output logic [1:0][TABLE_ENTRIES-1:0][IQ_BIT_W-1:0]   table_offset,
  output logic [1:0][NUM_PORTS-1:0][TABLE_IDX_W-1:0]    range_first,
  output logic [1:0][NUM_PORTS-1:0][TABLE_CNT_W-1:0]    range_count,
  output logic [1:0][NUM_PORTS-1:0]                     range_flexible,
  output logic                                          resolve_valid,
  output logic                                          resolve_copy,
  output logic [FLOW_W-1:0]                             resolve_key,
  output logic [IQ_BIT_W-1:0]                           resolve_offset,
  output logic                                          resolve_begin
);

  // ADDRESS DECODE
  logic                   region_sel;
  logic                   entry_sel;
  logic                   range_sel;
  logic                   copy_sel;
  logic [TABLE_IDX_W-1:0] entry_index;
  logic [PORT_W-1:0]      range_port;
  logic [1:0]             copy_locked;

  assign region_sel  = (bus_addr[15:11] == BASE[15:11]) && (bus_addr[1:0] == 2'b00);
  assign copy_sel    = bus_addr[10];
  assign entry_index = bus_addr[7:2];
  assign range_port  = bus_addr[3:2];
  assign entry_sel   = region_sel && (bus_addr[9:8] == 2'b00);
  assign range_sel   = region_sel && (bus_addr[9:8] == 2'b01) && (bus_addr[7:4] == 4'h0);
  assign table_hit   = entry_sel || range_sel;
  assign table_error = copy_locked[copy_sel];

  // WRITES
  logic write_ok;

  assign write_ok = bus_write && table_hit && !copy_locked[copy_sel];

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    for (genvar index = 0; index < TABLE_ENTRIES; index++) begin : g_entry
      logic entry_write;

      assign entry_write = write_ok && entry_sel && (copy_sel == 1'(unsigned'(copy)))
                        && (entry_index == TABLE_IDX_W'(unsigned'(index)));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          table_flow[copy][index]   <= '0;
          table_offset[copy][index] <= '0;
        end else if (entry_write) begin
          table_flow[copy][index]   <= bus_wdata[FLOW_W-1:0];
          table_offset[copy][index] <= bus_wdata[16+:IQ_BIT_W];
        end
      end
    end

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_range
      logic range_write;

      assign range_write = write_ok && range_sel && (copy_sel == 1'(unsigned'(copy)))
                        && (range_port == PORT_W'(unsigned'(port)));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          range_first[copy][port]    <= '0;
          range_count[copy][port]    <= '0;
          range_flexible[copy][port] <= 1'b0;
        end else if (range_write) begin
          range_first[copy][port]    <= bus_wdata[TABLE_IDX_W-1:0];
          range_count[copy][port]    <= bus_wdata[8+:TABLE_CNT_W];
          range_flexible[copy][port] <= bus_wdata[16];
        end
      end
    end
  end

  // CHECK
  logic                   check_done;
  logic                   check_pass;
  logic [TABLE_IDX_W-1:0] resolve_index;
  logic [FLOW_W-1:0]      resolve_flow;

  hfh_regs_table_check u_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .check_start    (switch_request),
    .check_copy     (!status_copy),
    .table_flow     (table_flow),
    .table_offset   (table_offset),
    .range_first    (range_first),
    .range_count    (range_count),
    .range_flexible (range_flexible),
    .flow_enable    (flow_enable),
    .flow_port      (flow_port),
    .flow_width     (flow_width),
    .flow_samples   (flow_samples),
    .flow_n_log2    (flow_n_log2),
    .port_option    (port_option),
    .check_done     (check_done),
    .check_pass     (check_pass),
    .check_rule     (status_rule),
    .check_index    (status_index),
    .resolve_valid  (resolve_valid),
    .resolve_index  (resolve_index),
    .resolve_flow   (resolve_flow),
    .resolve_offset (resolve_offset)
  );

  assign resolve_key   = KEY_BY_FLOW ? resolve_flow : resolve_index;
  assign resolve_copy  = !status_copy;
  assign resolve_begin = switch_request;

  // SWITCH STATE
  logic [NUM_PORTS-1:0] waiting_q;  // accepted copy not yet flipped on the port
  logic                 flipping_q;
  logic [NUM_PORTS-1:0] pending;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_sel
    assign pending[port] = table_sel[port].pending;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_sel[port] <= '0;
        waiting_q[port] <= 1'b0;
      end else if (check_done && check_pass) begin
        waiting_q[port] <= 1'b1;
      end else if (waiting_q[port] && (port_idle[port] || port_boundary[port])) begin
        waiting_q[port]          <= 1'b0;
        table_sel[port].active   <= status_copy;
        table_sel[port].pending  <= !port_idle[port];
        table_sel[port].flip_rfn <= port_boundary_rfn[port];
      end else if (table_sel[port].pending && (port_idle[port] || port_boundary[port])) begin
        table_sel[port].pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_copy    <= 1'b0;
      status_busy    <= 1'b0;
      status_done    <= 1'b0;
      status_refused <= 1'b0;
      flipping_q     <= 1'b0;
      refused_event  <= 1'b0;
      switched_event <= 1'b0;
    end else begin
      refused_event  <= 1'b0;
      switched_event <= 1'b0;
      if (switch_request) begin
        status_busy    <= 1'b1;
        status_done    <= 1'b0;
        status_refused <= 1'b0;
      end else if (check_done && !check_pass) begin
        status_busy    <= 1'b0;
        status_refused <= 1'b1;
        refused_event  <= 1'b1;
      end else if (check_done && check_pass) begin
        status_copy <= !status_copy;
        flipping_q  <= 1'b1;
      end else if (flipping_q && (waiting_q == '0)) begin
        flipping_q     <= 1'b0;
        status_busy    <= 1'b0;
        status_done    <= 1'b1;
        switched_event <= 1'b1;
      end
    end
  end

  // LOCKS
  assign switch_blocked = status_busy || (pending != '0);

  always_comb begin
    for (int unsigned copy = 0; copy < 2; copy++) begin
      copy_locked[copy] = switch_blocked || (status_copy == 1'(copy));
    end
  end

endmodule
