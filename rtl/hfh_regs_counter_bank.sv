// Counter RAM of one direction with its event arbiter and read-modify-write pipeline.
module hfh_regs_counter_bank
  import hfh_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 8,
    parameter int unsigned EVT_W = 4 + FLOW_W + MSG_SLOT_W + 1,  // slot, flow, extra and pair
    parameter logic [NUM_SOURCES-1:0] URGENT = '0,  // queues whose source cannot wait
    parameter int unsigned NUM_IDS = NUM_FLOW_CNT,
    parameter bit PAIRED = 1'b0,  // an event can also count the other counter of its word
    localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES)
) (
    input logic clk,
    input logic rst_n,
    input logic counter_clear,

    // REGISTER READ
    input  logic                 read_request,
    input  logic [   FLOW_W-1:0] read_flow,
    input  logic [          3:0] read_slot,     // counter within the flow's entries
    output logic                 read_valid,
    output logic [COUNTER_W-1:0] read_data,

    // EVENT QUEUES
    input  logic [NUM_SOURCES-1:0]            fifo_request,  // queue head counts in this bank
    input  logic [NUM_SOURCES-1:0][EVT_W-1:0] fifo_data,
    output logic [NUM_SOURCES-1:0]            fifo_pop
);

  localparam int unsigned ENTRIES = NUM_FLOWS * NUM_IDS;
  localparam int unsigned ADDR_W = $clog2(ENTRIES);

  function automatic logic [ADDR_W-1:0] entry_addr(input logic [FLOW_W-1:0] flow,
                                                   input logic [3:0] slot);
    entry_addr = ADDR_W'(flow) * ADDR_W'(NUM_IDS) + ADDR_W'(slot);
  endfunction

  // PRIORITY PICK
  // Urgent queues are served ahead of every other queue, and a single round-robin
  // pointer orders the queues within whichever class is served. The playout raises
  // at most 64 events in any 87 cycles, and APB allows at most one flow counter
  // read in 5 cycles. A run of cycles taken by its events and reads therefore ends
  // within 81 cycles (64 + ceil(81/5) = 81), which bounds its backlog (13, or 14
  // with the cycle a pushed entry needs to become visible). Any 83 cycles leave two
  // free, so the page buffer's two queued events wait at most that long. The
  // packetizer holds back while its queue has fewer than two free entries, so it
  // only ever waits for the reads.
  logic [NUM_SOURCES-1:0] urgent_requests;
  logic [NUM_SOURCES-1:0] class_requests;
  logic [   SOURCE_W-1:0] rr_ptr;
  logic [   SOURCE_W-1:0] grant;
  logic                   grant_valid;
  logic                   pick;

  assign urgent_requests = fifo_request & URGENT;
  assign class_requests  = (urgent_requests != '0) ? urgent_requests : fifo_request;

  always_comb begin
    grant       = '0;
    grant_valid = 1'b0;
    for (int unsigned step = 0; step < NUM_SOURCES; step++) begin
      if (!grant_valid && class_requests[rr_ptr+SOURCE_W'(step)]) begin
        grant       = rr_ptr + SOURCE_W'(step);
        grant_valid = 1'b1;
      end
    end
  end

  // APB reads take the pipeline slot, events wait in their queue for that cycle.
  assign pick = grant_valid && !read_request && !counter_clear;

  always_comb begin
    fifo_pop        = '0;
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
  // A bank with an even number of counters per flow keeps two of them in one
  // RAM word, which halves the depth for the same macro width. Every write
  // carries the whole word, with the other counter taken from the newest copy.
  localparam int unsigned HALVES = (NUM_IDS % 2 == 0) ? 2 : 1;
  localparam int unsigned WORDS = ENTRIES / HALVES;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned HALF_W = (HALVES > 1) ? 1 : 0;

  typedef logic [HALVES-1:0][COUNTER_W-1:0] word_t;

  if (PAIRED && (HALVES != 2)) begin : g_paired_check
    $error("a paired bank keeps exactly two counters per flow");
  end

  logic                         s0_valid;
  logic                         s0_read;
  logic  [          ADDR_W-1:0] s0_addr;
  logic                         s1_valid;
  logic                         s1_read;
  logic                         s1_stale;
  logic  [          ADDR_W-1:0] s1_addr;
  logic                         s2_valid;
  logic  [          ADDR_W-1:0] s2_addr;
  word_t                        s2_word;
  logic                         s3_valid;
  logic  [          ADDR_W-1:0] s3_addr;
  word_t                        s3_word;
  logic  [HALVES*COUNTER_W-1:0] ram_rd_data;
  word_t                        s1_latest;
  word_t                        s1_next;
  logic  [       COUNTER_W-1:0] s1_base;
  logic  [           WORDS-1:0] stale;  // word reads as zero until its next write
  logic                         s1_half;  // counter in the upper half of its word
  logic                         s1_other;

  logic  [          FLOW_W-1:0] pick_flow;
  logic  [                 3:0] pick_slot;
  logic  [      MSG_SLOT_W-1:0] pick_extra;
  logic                         pick_pair;
  logic  [      MSG_SLOT_W-1:0] s0_extra;
  logic  [      MSG_SLOT_W-1:0] s1_extra;
  logic                         s0_pair;
  logic                         s1_pair;  // the other counter of the word counts one too

  function automatic logic [WORD_ADDR_W-1:0] word_of(input logic [ADDR_W-1:0] addr);
    word_of = WORD_ADDR_W'(addr >> HALF_W);
  endfunction

  assign {pick_slot, pick_flow, pick_extra, pick_pair} = fifo_data[grant];
  assign s1_half = (HALVES > 1) && s1_addr[0];
  assign s1_other = (HALVES > 1) && !s1_addr[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s0_read  <= 1'b0;
      s0_addr  <= '0;
      s0_extra <= '0;
      s0_pair  <= 1'b0;
    end else if (counter_clear) begin
      s0_valid <= 1'b0;
      s0_read  <= 1'b0;
    end else if (read_request) begin
      s0_valid <= 1'b1;
      s0_read  <= 1'b1;
      s0_addr  <= entry_addr(read_flow, read_slot);
    end else begin
      s0_valid <= pick;
      s0_read  <= 1'b0;
      if (pick) begin
        s0_addr  <= entry_addr(pick_flow, pick_slot);
        s0_extra <= pick_extra;
        s0_pair  <= pick_pair && PAIRED;
      end
    end
  end

  hfh_ram_1r1w #(
      .WIDTH(HALVES * COUNTER_W),
      .DEPTH(WORDS),
      .MACRO(1'b1)
  ) u_ram (
      .clk    (clk),
      .rd_req (s0_valid),
      .rd_addr(word_of(s0_addr)),
      .rd_data(ram_rd_data),
      .wr_req (s2_valid),
      .wr_addr(word_of(s2_addr)),
      .wr_data((HALVES * COUNTER_W)'(s2_word))
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_read  <= 1'b0;
      s1_stale <= 1'b0;
      s1_addr  <= '0;
      s1_extra <= '0;
      s1_pair  <= 1'b0;
    end else begin
      s1_valid <= s0_valid && !counter_clear;
      s1_extra <= s0_extra;
      s1_pair  <= s0_pair;
      s1_read  <= s0_read;
      s1_stale <= stale[word_of(s0_addr)];
      s1_addr  <= s0_addr;
    end
  end

  // The two writes still in flight are newer than the RAM read data
  always_comb begin
    if (s2_valid && (word_of(s2_addr) == word_of(s1_addr))) begin
      s1_latest = s2_word;
    end else if (s3_valid && (word_of(s3_addr) == word_of(s1_addr))) begin
      s1_latest = s3_word;
    end else if (s1_stale) begin
      s1_latest = '0;
    end else begin
      s1_latest = word_t'(ram_rd_data);
    end
    s1_base = s1_latest[s1_half];
    s1_next = s1_latest;
    s1_next[s1_half] = s1_base + COUNTER_W'(s1_extra) + COUNTER_W'(1'b1);
    if (PAIRED) begin
      s1_next[s1_other] = s1_latest[s1_other] + COUNTER_W'(s1_pair);
    end
  end

  assign read_valid = s1_valid && s1_read;
  assign read_data  = s1_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_addr  <= '0;
      s2_word  <= '0;
      s3_valid <= 1'b0;
      s3_addr  <= '0;
      s3_word  <= '0;
    end else begin
      s2_valid <= s1_valid && !s1_read && !counter_clear;
      s3_valid <= s2_valid && !counter_clear;
      if (s1_valid && !s1_read) begin
        s2_addr <= s1_addr;
        s2_word <= s1_next;
      end
      if (s2_valid) begin
        s3_addr <= s2_addr;
        s3_word <= s2_word;
      end
    end
  end

  // CLEARED FLAGS
  // A flag covers a whole word, because a write zeroes the other counter of a
  // stale word along with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale <= '1;
    end else if (counter_clear) begin
      stale <= '1;
    end else if (s2_valid) begin
      stale[word_of(s2_addr)] <= 1'b0;
    end
  end

endmodule
