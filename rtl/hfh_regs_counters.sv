// Per-flow counters in RAM and global counters in flops.
module hfh_regs_counters
  import hfh_pkg::*;
#(
  parameter int unsigned NUM_FLOW_EVT = 8,
  parameter int unsigned NUM_GLOBAL_EVT = 10,
  parameter int unsigned FIFO_DEPTH = 8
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

  localparam int unsigned CNT_ENTRIES = NUM_FLOWS * NUM_FLOW_CNT;
  localparam int unsigned CNT_ADDR_W = $clog2(CNT_ENTRIES);
  localparam int unsigned EVT_W = 4 + FLOW_W;
  localparam int unsigned SOURCE_W = $clog2(NUM_FLOW_EVT);
  localparam int unsigned HITS_W = $clog2(NUM_GLOBAL_EVT + 1);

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

  function automatic logic [CNT_ADDR_W-1:0] counter_addr(input logic [FLOW_W-1:0] flow,
                                                         input logic [3:0] id);
    counter_addr = (CNT_ADDR_W'(flow) << 3) + (CNT_ADDR_W'(flow) << 1) + CNT_ADDR_W'(id);
  endfunction

  // EVENT QUEUES
  logic [NUM_FLOW_EVT-1:0]            fifo_push;
  logic [NUM_FLOW_EVT-1:0]            fifo_pop;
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
      .DEPTH (FIFO_DEPTH)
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

  // ROUND ROBIN PICK
  logic [SOURCE_W-1:0] rr_ptr;
  logic [SOURCE_W-1:0] grant;
  logic                grant_valid;
  logic                pick;

  always_comb begin
    grant       = '0;
    grant_valid = 1'b0;
    for (int unsigned step = 0; step < NUM_FLOW_EVT; step++) begin
      if (!grant_valid && !fifo_empty[rr_ptr+SOURCE_W'(step)]) begin
        grant       = rr_ptr + SOURCE_W'(step);
        grant_valid = 1'b1;
      end
    end
  end

  // APB reads take the pipeline slot, events wait in their queue for that cycle.
  assign pick = grant_valid && !(bus_read && flow_sel) && !counter_clear;

  always_comb begin
    fifo_pop = '0;
    fifo_pop[grant] = pick;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr <= '0;
    end else if (pick) begin
      rr_ptr <= grant + SOURCE_W'(1'b1);
    end
  end

  // READ-MODIFY-WRITE PIPELINE
  logic                  s0_valid;
  logic                  s0_read;
  logic [CNT_ADDR_W-1:0] s0_addr;
  logic                  s1_valid;
  logic                  s1_read;
  logic                  s1_stale;
  logic [CNT_ADDR_W-1:0] s1_addr;
  logic                  s2_valid;
  logic [CNT_ADDR_W-1:0] s2_addr;
  logic [COUNTER_W-1:0]  s2_value;
  logic                  s3_valid;
  logic [CNT_ADDR_W-1:0] s3_addr;
  logic [COUNTER_W-1:0]  s3_value;
  logic [COUNTER_W-1:0]  ram_rd_data;
  logic [COUNTER_W-1:0]  s1_base;
  logic [CNT_ENTRIES-1:0] stale;  // counter reads as zero until its next write

  logic [FLOW_W-1:0]     pick_flow;
  logic [3:0]            pick_id;

  assign {pick_id, pick_flow} = fifo_data[grant];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s0_read  <= 1'b0;
      s0_addr  <= '0;
    end else if (counter_clear) begin
      s0_valid <= 1'b0;
      s0_read  <= 1'b0;
    end else if (bus_read && flow_sel) begin
      s0_valid <= 1'b1;
      s0_read  <= 1'b1;
      s0_addr  <= counter_addr(read_flow, read_id);
    end else begin
      s0_valid <= pick;
      s0_read  <= 1'b0;
      if (pick) begin
        s0_addr <= counter_addr(pick_flow, pick_id);
      end
    end
  end

  hfh_ram_1r1w #(
    .WIDTH (COUNTER_W),
    .DEPTH (CNT_ENTRIES)
  ) u_ram (
    .clk     (clk),
    .rd_req  (s0_valid),
    .rd_addr (s0_addr),
    .rd_data (ram_rd_data),
    .wr_req  (s2_valid),
    .wr_addr (s2_addr),
    .wr_data (s2_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_read  <= 1'b0;
      s1_stale <= 1'b0;
      s1_addr  <= '0;
    end else begin
      s1_valid <= s0_valid && !counter_clear;
      s1_read  <= s0_read;
      s1_stale <= stale[s0_addr];
      s1_addr  <= s0_addr;
    end
  end

  // The two writes still in flight are newer than the RAM read data.
  always_comb begin
    if (s2_valid && (s2_addr == s1_addr)) begin
      s1_base = s2_value;
    end else if (s3_valid && (s3_addr == s1_addr)) begin
      s1_base = s3_value;
    end else if (s1_stale) begin
      s1_base = '0;
    end else begin
      s1_base = ram_rd_data;
    end
  end

  assign cnt_read_valid = s1_valid && s1_read;
  assign cnt_read_data  = s1_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_addr  <= '0;
      s2_value <= '0;
      s3_valid <= 1'b0;
      s3_addr  <= '0;
      s3_value <= '0;
    end else begin
      s2_valid <= s1_valid && !s1_read && !counter_clear;
      s3_valid <= s2_valid && !counter_clear;
      if (s1_valid && !s1_read) begin
        s2_addr  <= s1_addr;
        s2_value <= s1_base + COUNTER_W'(1'b1);
      end
      if (s2_valid) begin
        s3_addr  <= s2_addr;
        s3_value <= s2_value;
      end
    end
  end

  // CLEARED FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale <= '1;
    end else if (counter_clear) begin
      stale <= '1;
    end else if (s2_valid) begin
      stale[s2_addr] <= 1'b0;
    end
  end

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
