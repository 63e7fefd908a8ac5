// Per-flow counters in RAM and global counters in flops.
module hfh_regs_counters
  import hfh_pkg::*;
#(
  parameter int unsigned NUM_FLOW_EVT = 8,
  parameter int unsigned NUM_GLOBAL_EVT = 10,
  parameter int unsigned FIFO_DEPTH = 8,
  parameter int unsigned URGENT_DEPTH = 16
) (
  input  logic                                   clk,
  input  logic                                   rst_n,

  // REGISTER BUS
  input  logic                                   bus_read,
  input  logic [APB_ADDR_W-1:0]                  bus_addr,
  output logic                                   cnt_hit,
  output logic                                   cnt_slow,
  output logic [APB_DATA_W-1:0]                  cnt_rdata,
  output logic                                   cnt_read_valid,
  output logic [COUNTER_W-1:0]                   cnt_read_data,
  input  logic                                   counter_clear,

  // EVENTS
  input  hfh_flow_evt_t   [NUM_FLOW_EVT-1:0]     flow_evt,
  output logic            [NUM_FLOW_EVT-1:0]     flow_evt_ready,
  input  hfh_global_evt_t [NUM_GLOBAL_EVT-1:0]   global_evt,
  output logic            [NUM_GLOBAL_CNT-1:0]   global_seen,
  output logic                                   ul_flow_error,
  output logic                                   dl_flow_error
);

  localparam int unsigned EVT_W = 4 + FLOW_W;
  localparam int unsigned HITS_W = $clog2(NUM_GLOBAL_EVT + 1);
  localparam int unsigned UL_IDS = 3;

  // ADDRESS DECODE
  logic                   flow_sel;
  logic                   global_sel;
  logic [3:0]             read_id;
  logic [FLOW_W-1:0]      read_flow;
  logic [4:0]             global_index;

  assign read_id      = bus_addr[5:2];
  assign read_flow    = bus_addr[11:6];
  assign global_index = bus_addr[6:2];
  assign flow_sel     = (bus_addr[15:12] == 4'h8) && (bus_addr[1:0] == 2'b00)
                     && (read_id < 4'(NUM_FLOW_CNT));
  assign global_sel   = (bus_addr[15:7] == 9'h120) && (bus_addr[1:0] == 2'b00)
                     && (global_index < 5'(NUM_GLOBAL_CNT));
  assign cnt_hit      = flow_sel || global_sel;
  assign cnt_slow     = flow_sel;

  // DIRECTION SPLIT
  localparam logic [NUM_FLOW_EVT-1:0] URGENT_SOURCES = 8'b0100_0100;  // packetizer, playout
  localparam int unsigned DL_IDS = NUM_FLOW_CNT - UL_IDS;

  logic ul_read;
  logic dl_read;

  assign ul_read      = bus_read && flow_sel && (read_id < 4'(UL_IDS));
  assign dl_read      = bus_read && flow_sel && (read_id >= 4'(UL_IDS));

  // EVENT QUEUES
  logic [NUM_FLOW_EVT-1:0]            fifo_push;
  logic [NUM_FLOW_EVT-1:0]            fifo_pop;
  logic [NUM_FLOW_EVT-1:0]            ul_pop;
  logic [NUM_FLOW_EVT-1:0]            dl_pop;
  logic [NUM_FLOW_EVT-1:0]            fifo_empty;
  logic [NUM_FLOW_EVT-1:0]            fifo_full;
  logic [NUM_FLOW_EVT-1:0]            event_valid;
  logic [NUM_FLOW_EVT-1:0][EVT_W-1:0] fifo_data;

  for (genvar source = 0; source < NUM_FLOW_EVT; source++) begin : g_fifo
    assign event_valid[source] = flow_evt[source].valid && !counter_clear
                              && (flow_evt[source].id <= CNT_DL_LOST);

    // A full queue drops the event rather than overwrite its oldest entry, and the checker flags it.
    assign fifo_push[source] = event_valid[source] && (!fifo_full[source] || fifo_pop[source]);

    hfh_regs_event_fifo #(
      .WIDTH (EVT_W),
      .DEPTH (URGENT_SOURCES[source] ? URGENT_DEPTH : FIFO_DEPTH)
    ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (counter_clear),
      .push      (fifo_push[source]),
      .push_data ({flow_evt[source].id, flow_evt[source].flow}),
      .pop       (fifo_pop[source]),
      .pop_data  (fifo_data[source]),
      .empty     (fifo_empty[source]),
      .full      (fifo_full[source]),
      .room      (flow_evt_ready[source])
    );
  end

  // Each queue head goes to the bank of its counter.
  logic [NUM_FLOW_EVT-1:0] ul_request;
  logic [NUM_FLOW_EVT-1:0] dl_request;

  for (genvar source = 0; source < NUM_FLOW_EVT; source++) begin : g_route
    logic head_uplink;

    assign head_uplink        = fifo_data[source][EVT_W-1-:4] < 4'(UL_IDS);
    assign ul_request[source] = !fifo_empty[source] && head_uplink;
    assign dl_request[source] = !fifo_empty[source] && !head_uplink;
  end

  assign fifo_pop = ul_pop | dl_pop;

  // COUNTER BANKS
  logic                 ul_read_valid;
  logic [COUNTER_W-1:0] ul_read_data;
  logic                 dl_read_valid;
  logic [COUNTER_W-1:0] dl_read_data;

  hfh_regs_counter_bank #(
    .NUM_SOURCES (NUM_FLOW_EVT),
    .EVT_W       (EVT_W),
    .URGENT      (URGENT_SOURCES),
    .ID_FIRST    (int'(CNT_UL_SENT)),
    .NUM_IDS     (UL_IDS)
  ) u_ul_bank (
    .clk           (clk),
    .rst_n         (rst_n),
    .counter_clear (counter_clear),
    .read_request  (ul_read),
    .read_flow     (read_flow),
    .read_id       (read_id),
    .read_valid    (ul_read_valid),
    .read_data     (ul_read_data),
    .fifo_request  (ul_request),
    .fifo_data     (fifo_data),
    .fifo_pop      (ul_pop)
  );

  hfh_regs_counter_bank #(
    .NUM_SOURCES (NUM_FLOW_EVT),
    .EVT_W       (EVT_W),
    .URGENT      (URGENT_SOURCES),
    .ID_FIRST    (int'(CNT_DL_ACCEPTED)),
    .NUM_IDS     (DL_IDS)
  ) u_dl_bank (
    .clk           (clk),
    .rst_n         (rst_n),
    .counter_clear (counter_clear),
    .read_request  (dl_read),
    .read_flow     (read_flow),
    .read_id       (read_id),
    .read_valid    (dl_read_valid),
    .read_data     (dl_read_data),
    .fifo_request  (dl_request),
    .fifo_data     (fifo_data),
    .fifo_pop      (dl_pop)
  );

  assign cnt_read_valid = ul_read_valid || dl_read_valid;
  assign cnt_read_data  = ul_read_valid ? ul_read_data : dl_read_data;

  // GLOBAL COUNTERS
  hfh_global_evt_t [NUM_GLOBAL_EVT-1:0]                 global_stage;
  logic            [NUM_GLOBAL_CNT-1:0][COUNTER_W-1:0]  global_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_stage <= '0;
    end else if (counter_clear) begin
      global_stage <= '0;
    end else begin
      global_stage <= global_evt;
    end
  end

  for (genvar counter = 0; counter < NUM_GLOBAL_CNT; counter++) begin : g_global
    logic [HITS_W-1:0] hits;

    always_comb begin
      hits = '0;
      for (int unsigned source = 0; source < NUM_GLOBAL_EVT; source++) begin
        if (global_stage[source].valid && (global_stage[source].id == hfh_global_cnt_e'(counter))) begin
          hits = hits + HITS_W'(1'b1);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        global_count[counter] <= '0;
      end else if (counter_clear) begin
        global_count[counter] <= '0;
      end else if (hits != '0) begin
        global_count[counter] <= global_count[counter] + COUNTER_W'(hits);
      end
    end
  end

  assign cnt_rdata = global_sel ? global_count[global_index] : '0;

  // ERROR EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_seen   <= '0;
      ul_flow_error <= 1'b0;
      dl_flow_error <= 1'b0;
    end else begin
      global_seen   <= '0;
      ul_flow_error <= 1'b0;
      dl_flow_error <= 1'b0;
      for (int unsigned source = 0; source < NUM_GLOBAL_EVT; source++) begin
        if (global_evt[source].valid && (global_evt[source].id <= GCNT_PORT3_UL_OVERRUN)) begin
          global_seen[global_evt[source].id] <= 1'b1;
        end
      end
      for (int unsigned source = 0; source < NUM_FLOW_EVT; source++) begin
        if (flow_evt[source].valid) begin
          unique case (flow_evt[source].id)
            CNT_UL_DROPPED, CNT_UL_DEADLINE: ul_flow_error <= 1'b1;
            CNT_DL_LATE, CNT_DL_EARLY, CNT_DL_DUPLICATE, CNT_DL_SEQUENCE, CNT_DL_FORMAT,
            CNT_DL_LOST: dl_flow_error <= 1'b1;
            CNT_UL_SENT, CNT_DL_ACCEPTED: ;
          endcase
        end
      end
    end
  end

endmodule
