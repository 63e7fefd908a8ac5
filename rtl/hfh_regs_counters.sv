// Per-flow counters in RAM and global counters in flops.
module hfh_regs_counters
  import hfh_pkg::*;
#(
  parameter int unsigned NUM_FLOW_EVT = 8,
  parameter int unsigned NUM_GLOBAL_EVT = 12,
  parameter bit          CW_TUNNEL = 1'b0,  // control-word counters after the global ones
  parameter int unsigned FIFO_DEPTH = 8,
  parameter int unsigned URGENT_DEPTH = 16
) (
  input  logic                                   clk,
  input  logic                                   rst_n,

  // REGISTER BUS
  input  logic                                   bus_read,
  input  logic [APB_ADDR_W-1:0]                  bus_addr,
  output logic                                   cnt_hit,  // every counter read waits for a RAM
  output logic                                   cnt_read_valid,
  output logic [COUNTER_W-1:0]                   cnt_read_data,
  input  logic                                   counter_clear,

  // EVENTS
  input  hfh_flow_evt_t   [NUM_FLOW_EVT-1:0]     flow_evt,
  output logic            [NUM_FLOW_EVT-1:0]     flow_evt_ready,
  input  hfh_global_evt_t [NUM_GLOBAL_EVT-1:0]   global_evt,
  output logic            [NUM_GLOBAL_CNT-1:0]   global_seen,
  output logic                                   ul_flow_error,
  output logic                                   dl_flow_error,
  output logic                                   cw_dl_error
);

  localparam int unsigned BASE_W = 4 + FLOW_W;
  localparam int unsigned EVT_W = BASE_W + MSG_SLOT_W + 1;  // slot, flow, extra and pair
  localparam int unsigned HITS_W = $clog2(NUM_GLOBAL_EVT + 1);

  // ADDRESS DECODE
  logic                   flow_sel;
  logic                   global_sel;
  logic [3:0]             read_id;
  logic [FLOW_W-1:0]      read_flow;
  hfh_global_cnt_e        read_global_id;

  // Global and control-word counter n sits at 0x9000 + 4n, so the address is the counter ID.
  assign read_id      = bus_addr[5:2];
  assign read_flow    = bus_addr[11:6];
  assign flow_sel     = (bus_addr[15:12] == 4'h8) && (bus_addr[1:0] == 2'b00)
                     && (read_id < 4'(NUM_FLOW_CNT));
  assign global_sel   = (bus_addr[15:9] == 7'h48) && (bus_addr[1:0] == 2'b00)
                     && global_known(read_global_id);
  assign cnt_hit      = flow_sel || global_sel;

  assign read_global_id = hfh_global_cnt_e'(bus_addr[8:2]);

  // COUNTER RAMS
  // The counters that the packetizer and the playout raise sit in RAMs of their
  // own, so a throttled source never waits behind their bursts. Only the page
  // buffer shares the LOST RAM with the playout, and it keeps two events queued.
  // SENT and DEADLINE of a flow share one word, so a late message is counted
  // in one access.
  localparam int unsigned NUM_RAMS = 4;
  localparam int unsigned RAM_SEL_W = 2;
  localparam logic [RAM_SEL_W-1:0] RAM_SENT = 2'd0;
  localparam logic [RAM_SEL_W-1:0] RAM_DROPPED = 2'd1;
  localparam logic [RAM_SEL_W-1:0] RAM_DL = 2'd2;
  localparam logic [RAM_SEL_W-1:0] RAM_LOST = 2'd3;
  localparam int unsigned RAM_IDS[NUM_RAMS] = '{2, 1, 6, 1};
  localparam bit RAM_PAIRED[NUM_RAMS] = '{1'b1, 1'b0, 1'b0, 1'b0};

  function automatic logic [RAM_SEL_W-1:0] counter_ram(input hfh_flow_cnt_e id);
    case (id)
      CNT_UL_SENT, CNT_UL_DEADLINE: counter_ram = RAM_SENT;
      CNT_UL_DROPPED:               counter_ram = RAM_DROPPED;
      CNT_DL_LOST:                  counter_ram = RAM_LOST;
      CNT_DL_ACCEPTED, CNT_DL_LATE, CNT_DL_EARLY, CNT_DL_DUPLICATE, CNT_DL_SEQUENCE,
      CNT_DL_FORMAT:                counter_ram = RAM_DL;
      default:                      counter_ram = RAM_DL;
    endcase
  endfunction

  // Position of a counter among its flow's entries in its RAM
  function automatic logic [3:0] counter_slot(input hfh_flow_cnt_e id);
    case (id)
      CNT_UL_SENT, CNT_UL_DROPPED, CNT_DL_LOST: counter_slot = 4'd0;
      CNT_UL_DEADLINE:                          counter_slot = 4'd1;
      CNT_DL_ACCEPTED, CNT_DL_LATE, CNT_DL_EARLY, CNT_DL_DUPLICATE, CNT_DL_SEQUENCE,
      CNT_DL_FORMAT:                            counter_slot = 4'(id) - 4'(CNT_DL_ACCEPTED);
      default:                                  counter_slot = 4'd0;
    endcase
  endfunction

  // EVENT QUEUES
  // The packetizer's DEADLINE event comes only together with the SENT event of
  // the same message, so it rides in the SENT queue entry as the pair flag. The
  // packetizer judges a message only while its queue holds two events or fewer,
  // and its event follows a cycle later, so four entries always suffice.
  localparam logic [NUM_FLOW_EVT-1:0] URGENT_SOURCES = 8'b0100_0100;  // packetizer, playout
  localparam logic [NUM_FLOW_EVT-1:0] SINGLE_SOURCES = 8'b0000_1000;  // page buffer
  localparam int unsigned RIDER = 1;  // packetizer DEADLINE
  localparam int unsigned RIDER_HOST = 2;  // packetizer SENT
  localparam int unsigned HOST_DEPTH = 4;

  // The rider has no queue, so its bits of fifo_push and fifo_full are tied off
  // and only the checker reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_FLOW_EVT-1:0]                fifo_push;
  logic [NUM_FLOW_EVT-1:0]                fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_FLOW_EVT-1:0]                fifo_pop;
  logic [NUM_FLOW_EVT-1:0]                fifo_empty;
  logic [NUM_FLOW_EVT-1:0]                event_valid;
  logic [NUM_FLOW_EVT-1:0][RAM_SEL_W-1:0] fifo_ram;  // RAM of each queue head
  logic [NUM_FLOW_EVT-1:0][EVT_W-1:0]     fifo_data;

  for (genvar source = 0; source < NUM_FLOW_EVT; source++) begin : g_fifo
    // The page buffer queues two events at most, so that its flush rarely waits for the
    // LOST RAM, and only it sends extra counts.
    localparam bit SINGLE = SINGLE_SOURCES[source];
    localparam bit HOST = (source == RIDER_HOST);
    localparam int unsigned DEPTH = HOST ? HOST_DEPTH
                                  : URGENT_SOURCES[source] ? URGENT_DEPTH
                                  : (SINGLE ? 2 : FIFO_DEPTH);
    localparam int unsigned RESERVE = SINGLE ? 1 : (HOST ? 2 : 5);
    localparam int unsigned TAIL_W = SINGLE ? MSG_SLOT_W : (HOST ? 1 : 0);
    localparam int unsigned WIDTH = BASE_W + TAIL_W;

    assign event_valid[source] = flow_evt[source].valid && !counter_clear
                              && (flow_evt[source].id <= CNT_DL_LOST);

    if (source == RIDER) begin : g_rider
      assign fifo_push[source]      = 1'b0;
      assign fifo_empty[source]     = 1'b1;
      assign fifo_full[source]      = 1'b0;
      assign flow_evt_ready[source] = 1'b1;
      assign fifo_ram[source]       = RAM_SENT;
      assign fifo_data[source]      = '0;
    end else begin : g_queue
      logic [WIDTH-1:0]  push_data;
      logic [WIDTH-1:0]  pop_data;
      hfh_flow_cnt_e     pop_id;
      logic [FLOW_W-1:0] pop_flow;

      // A full queue drops the event rather than overwrite its oldest entry, and the checker
      // flags it.
      assign fifo_push[source] = event_valid[source] && (!fifo_full[source] || fifo_pop[source]);

      hfh_regs_event_fifo #(
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTH),
        .RESERVE (RESERVE)
      ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (counter_clear),
        .push      (fifo_push[source]),
        .push_data (push_data),
        .pop       (fifo_pop[source]),
        .pop_data  (pop_data),
        .empty     (fifo_empty[source]),
        .full      (fifo_full[source]),
        .room      (flow_evt_ready[source])
      );

      // Queue entries keep the counter ID, and the banks take its slot
      assign pop_id           = hfh_flow_cnt_e'(pop_data[WIDTH-1-:4]);
      assign pop_flow         = pop_data[WIDTH-5-:FLOW_W];
      assign fifo_ram[source] = counter_ram(pop_id);

      if (SINGLE) begin : g_extra
        assign push_data = {flow_evt[source].id, flow_evt[source].flow, flow_evt[source].extra};
        assign fifo_data[source] = {counter_slot(pop_id), pop_flow, pop_data[MSG_SLOT_W-1:0], 1'b0};
      end else if (HOST) begin : g_host
        assign push_data = {flow_evt[source].id, flow_evt[source].flow, event_valid[RIDER]};
        assign fifo_data[source] = {counter_slot(pop_id), pop_flow, MSG_SLOT_W'(0), pop_data[0]};
      end else begin : g_plain
        assign push_data = {flow_evt[source].id, flow_evt[source].flow};
        assign fifo_data[source] = {counter_slot(pop_id), pop_flow, MSG_SLOT_W'(0), 1'b0};
      end
    end
  end

  // RAM PIPELINES
  logic [NUM_RAMS-1:0][NUM_FLOW_EVT-1:0] ram_request;
  logic [NUM_RAMS-1:0][NUM_FLOW_EVT-1:0] ram_pop;
  logic [NUM_RAMS-1:0]                   ram_read;
  logic [NUM_RAMS-1:0]                   ram_read_valid;
  logic [NUM_RAMS-1:0][COUNTER_W-1:0]    ram_read_data;
  logic [3:0]                            read_slot;

  assign read_slot = counter_slot(hfh_flow_cnt_e'(read_id));

  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_ram
    for (genvar source = 0; source < NUM_FLOW_EVT; source++) begin : g_route
      assign ram_request[ram][source] = !fifo_empty[source]
                                       && (fifo_ram[source] == RAM_SEL_W'(unsigned'(ram)));
    end

    assign ram_read[ram] = bus_read && flow_sel && (counter_ram(hfh_flow_cnt_e'(read_id)) == RAM_SEL_W'(unsigned'(ram)));

    hfh_regs_counter_bank #(
      .NUM_SOURCES (NUM_FLOW_EVT),
      .EVT_W       (EVT_W),
      .URGENT      (URGENT_SOURCES),
      .NUM_IDS     (RAM_IDS[ram]),
      .PAIRED      (RAM_PAIRED[ram])
    ) u_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .counter_clear (counter_clear),
      .read_request  (ram_read[ram]),
      .read_flow     (read_flow),
      .read_slot     (read_slot),
      .read_valid    (ram_read_valid[ram]),
      .read_data     (ram_read_data[ram]),
      .fifo_request  (ram_request[ram]),
      .fifo_data     (fifo_data),
      .fifo_pop      (ram_pop[ram])
    );
  end

  logic                 global_read_valid;
  logic [COUNTER_W-1:0] global_read_data;

  always_comb begin
    fifo_pop      = '0;
    cnt_read_data = global_read_valid ? global_read_data : '0;
    for (int unsigned ram = 0; ram < NUM_RAMS; ram++) begin
      fifo_pop = fifo_pop | ram_pop[ram];
      if (ram_read_valid[ram]) begin
        cnt_read_data = cnt_read_data | ram_read_data[ram];
      end
    end
  end

  assign cnt_read_valid = (|ram_read_valid) || global_read_valid;

  // GLOBAL COUNTERS
  // Events add to a small pending count per counter, and a sweep folds one
  // pending count into the counter RAM in every cycle that no global counter
  // read takes, so one 32-bit adder serves all counters. APB reads come at most
  // one in 4 cycles, so every counter is folded within 4/3 of the sweep length
  // (32 cycles, or 80 with the control-word counters), and its pending count
  // never holds more than the events of that many cycles plus one. Events go
  // straight into the pending counts, so every source drives them from a flop.
  localparam int unsigned NUM_CW_COUNTERS = CW_TUNNEL ? NUM_PORTS * NUM_CW_CNT : 0;
  localparam int unsigned NUM_COUNTERS = NUM_GLOBAL_CNT + NUM_CW_COUNTERS;
  localparam int unsigned GLOBAL_ADDR_W = $clog2(NUM_COUNTERS);
  localparam int unsigned SWEEP_CYCLES = (4 * NUM_COUNTERS + 2) / 3;
  localparam int unsigned PENDING_W = $clog2(NUM_GLOBAL_EVT * (SWEEP_CYCLES + 1) + 1);
  localparam logic [GLOBAL_ADDR_W-1:0] SWEEP_LAST = GLOBAL_ADDR_W'(NUM_COUNTERS - 1);

  function automatic logic global_known(input hfh_global_cnt_e id);
    logic [6:0] value;
    value = 7'(id);
    if (value < 7'(NUM_GLOBAL_CNT)) begin
      global_known = 1'b1;
    end else begin
      global_known = CW_TUNNEL && (value >= 7'(GCNT_CW_BASE))
                  && (value < 7'(GCNT_CW_BASE + 16 * NUM_PORTS))
                  && (value[3:0] < 4'(NUM_CW_CNT));
    end
  endfunction

  // Control-word counter c of port p is RAM entry 24 + 4c + p.
  function automatic logic [GLOBAL_ADDR_W-1:0] global_entry(input hfh_global_cnt_e id);
    logic [6:0]        value;
    logic [PORT_W-1:0] port;
    value = 7'(id);
    port  = PORT_W'(value[6:4] - 3'(GCNT_CW_BASE / 16));
    if (value < 7'(NUM_GLOBAL_CNT)) begin
      global_entry = GLOBAL_ADDR_W'(value);
    end else begin
      global_entry = GLOBAL_ADDR_W'(NUM_GLOBAL_CNT) + GLOBAL_ADDR_W'({value[3:0], port});
    end
  endfunction

  // The ID is built here because gcnt_cw() fails the enum checks of Verilator in a constant.
  function automatic hfh_global_cnt_e entry_id(input int unsigned entry);
    int unsigned port;
    int unsigned kind;
    port = (entry - NUM_GLOBAL_CNT) % NUM_PORTS;
    kind = (entry - NUM_GLOBAL_CNT) / NUM_PORTS;
    if (entry < NUM_GLOBAL_CNT) begin
      entry_id = hfh_global_cnt_e'(7'(entry));
    end else begin
      entry_id = hfh_global_cnt_e'(7'(GCNT_CW_BASE + 16 * port + kind));
    end
  endfunction

  logic [NUM_COUNTERS-1:0][PENDING_W-1:0] pending_q;
  logic [NUM_COUNTERS-1:0]                global_stale_q;  // reads as zero
  logic [GLOBAL_ADDR_W-1:0]               sweep_q;
  logic                                   global_read;
  logic                                   fold;

  assign global_read = bus_read && global_sel;
  assign fold        = !global_read && !counter_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
    end else if (fold) begin
      sweep_q <= (sweep_q == SWEEP_LAST) ? '0 : sweep_q + GLOBAL_ADDR_W'(1'b1);
    end
  end

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_global
    localparam hfh_global_cnt_e ID = entry_id(counter);

    logic [HITS_W-1:0] hits;
    logic              folded;

    always_comb begin
      hits = '0;
      for (int unsigned source = 0; source < NUM_GLOBAL_EVT; source++) begin
        if (global_evt[source].valid && (global_evt[source].id == ID)) begin
          hits = hits + HITS_W'(1'b1);
        end
      end
    end

    assign folded = fold && (sweep_q == GLOBAL_ADDR_W'(unsigned'(counter)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[counter] <= '0;
      end else if (counter_clear) begin
        pending_q[counter] <= '0;
      end else if (folded) begin
        pending_q[counter] <= PENDING_W'(hits);
      end else if (hits != '0) begin
        pending_q[counter] <= pending_q[counter] + PENDING_W'(hits);
      end
    end
  end

  // FOLD AND READ PIPELINE
  logic                     g1_valid;
  logic                     g1_read;
  logic                     g1_stale;
  logic [GLOBAL_ADDR_W-1:0] g1_addr;
  logic [PENDING_W-1:0]     g1_pending;
  logic                     g2_valid;
  logic [GLOBAL_ADDR_W-1:0] g2_addr;
  logic [COUNTER_W-1:0]     g2_value;
  logic                     g3_valid;
  logic [GLOBAL_ADDR_W-1:0] g3_addr;
  logic [COUNTER_W-1:0]     g3_value;
  logic [GLOBAL_ADDR_W-1:0] g0_addr;
  logic [COUNTER_W-1:0]     global_rd_data;
  logic [COUNTER_W-1:0]     g1_base;

  assign g0_addr = global_read ? global_entry(read_global_id) : sweep_q;

  hfh_ram_1r1w #(
    .WIDTH (COUNTER_W),
    .DEPTH (NUM_COUNTERS),
    .MACRO (1'b1)
  ) u_global_ram (
    .clk     (clk),
    .rd_req  (global_read || fold),
    .rd_addr (g0_addr),
    .rd_data (global_rd_data),
    .wr_req  (g2_valid),
    .wr_addr (g2_addr),
    .wr_data (g2_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid   <= 1'b0;
      g1_read    <= 1'b0;
      g1_stale   <= 1'b0;
      g1_addr    <= '0;
      g1_pending <= '0;
    end else begin
      g1_valid <= global_read || fold;
      g1_read  <= global_read;
      g1_stale <= global_stale_q[g0_addr];
      g1_addr  <= g0_addr;
      if (fold) begin
        g1_pending <= pending_q[sweep_q];
      end
    end
  end

  // The two writes still in flight are newer than the RAM read data.
  always_comb begin
    if (g2_valid && (g2_addr == g1_addr)) begin
      g1_base = g2_value;
    end else if (g3_valid && (g3_addr == g1_addr)) begin
      g1_base = g3_value;
    end else if (g1_stale) begin
      g1_base = '0;
    end else begin
      g1_base = global_rd_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g2_valid <= 1'b0;
      g2_addr  <= '0;
      g2_value <= '0;
      g3_valid <= 1'b0;
      g3_addr  <= '0;
      g3_value <= '0;
    end else begin
      g2_valid <= g1_valid && !g1_read && !counter_clear;
      g3_valid <= g2_valid && !counter_clear;
      if (g1_valid && !g1_read) begin
        g2_addr  <= g1_addr;
        g2_value <= g1_base + COUNTER_W'(g1_pending);
      end
      if (g2_valid) begin
        g3_addr  <= g2_addr;
        g3_value <= g2_value;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_stale_q <= '1;
    end else if (counter_clear) begin
      global_stale_q <= '1;
    end else if (g2_valid) begin
      global_stale_q[g2_addr] <= 1'b0;
    end
  end

  assign global_read_valid = g1_valid && g1_read;
  assign global_read_data  = g1_base;

  // ERROR EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_seen   <= '0;
      ul_flow_error <= 1'b0;
      dl_flow_error <= 1'b0;
      cw_dl_error   <= 1'b0;
    end else begin
      global_seen   <= '0;
      ul_flow_error <= 1'b0;
      dl_flow_error <= 1'b0;
      cw_dl_error   <= 1'b0;
      for (int unsigned source = 0; source < NUM_GLOBAL_EVT; source++) begin
        if (global_evt[source].valid && (global_evt[source].id <= GCNT_PORT3_UL_OVERRUN)) begin
          global_seen[5'(global_evt[source].id)] <= 1'b1;
        end
        if (global_evt[source].valid && global_known(global_evt[source].id)
            && (7'(global_evt[source].id) >= 7'(GCNT_CW_BASE))
            && (global_evt[source].id[3:0] >= 4'(CW_CNT_LATE))) begin
          cw_dl_error <= 1'b1;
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
