// Downlink page map, free list and page allocation of the page buffer.
module hfh_pool_dl_map #(
    parameter  int unsigned NUM_PAGES   = 1024,
    parameter  int unsigned FIRST_PAGE  = 136,                    // pages below are uplink rings
    parameter  int unsigned MAP_ENTRIES = 2048,
    parameter  int unsigned NUM_LANES   = 2,
    localparam int unsigned PAGE_W      = $clog2(NUM_PAGES),
    localparam int unsigned ENTRY_W     = $clog2(MAP_ENTRIES),
    localparam int unsigned COUNT_W     = $clog2(NUM_PAGES + 1),
    localparam int unsigned POOL_PAGES  = NUM_PAGES - FIRST_PAGE
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    output logic busy,

    // OPERATIONS, RESULT TWO CYCLES LATER
    input  logic               op_valid,
    output logic               op_ready,
    input  logic               op_alloc,       // translate, allocate when unmapped
    input  logic               op_drop,        // translate only, never allocate
    input  logic [ENTRY_W-1:0] op_entry,
    output logic               result_mapped,
    output logic               result_nopage,
    output logic [ PAGE_W-1:0] result_page,

    // READ LANE LOOKUPS, RESULT ONE CYCLE LATER
    input  logic [NUM_LANES-1:0]              lookup_valid,
    input  logic [NUM_LANES-1:0][ENTRY_W-1:0] lookup_entry,
    output logic [NUM_LANES-1:0]              lookup_mapped,
    output logic [NUM_LANES-1:0][ PAGE_W-1:0] lookup_page,

    // STATUS
    output logic [COUNT_W-1:0] free_count
);

  localparam int unsigned INIT_CYCLES = (MAP_ENTRIES > POOL_PAGES) ? MAP_ENTRIES : POOL_PAGES;
  localparam int unsigned INIT_W = $clog2(INIT_CYCLES + 1);

  typedef struct packed {
    logic              mapped;
    logic [PAGE_W-1:0] page;
  } entry_t;

  typedef struct packed {
    logic               alloc;
    logic               drop;
    logic [ENTRY_W-1:0] entry;
  } op_t;

  logic                 init_active;
  logic   [ INIT_W-1:0] init_count;
  op_t                  op_read;  // map read issued
  op_t                  op_decide;  // map data back
  logic                 op_read_valid;
  logic                 op_decide_valid;
  entry_t               map_rdata;
  entry_t               map_current;
  logic                 last_write_valid;
  logic   [ENTRY_W-1:0] last_write_entry;
  entry_t               last_write_word;

  logic                 map_wr_req;
  logic   [ENTRY_W-1:0] map_wr_addr;
  entry_t               map_wr_data;

  logic   [ PAGE_W-1:0] free_read_ptr;
  logic   [ PAGE_W-1:0] free_read_ptr_next;
  logic   [ PAGE_W-1:0] free_write_ptr;
  logic   [ PAGE_W-1:0] free_rdata;
  logic   [ PAGE_W-1:0] free_head;
  logic                 free_bypass;
  logic   [ PAGE_W-1:0] free_bypass_page;
  logic                 free_push;
  logic   [ PAGE_W-1:0] free_push_page;
  logic                 free_pop;
  logic                 free_wr_req;
  logic   [ PAGE_W-1:0] free_wr_addr;
  logic   [ PAGE_W-1:0] free_wr_data;

  function automatic logic [PAGE_W-1:0] next_page_ptr(input logic [PAGE_W-1:0] ptr);
    return (ptr == PAGE_W'(NUM_PAGES - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // INITIALIZATION
  // Every map entry is cleared and the free list is rebuilt from scratch, so a
  // downlink reset frees every downlink page whatever state it finds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_count  <= '0;
    end else if (clear) begin
      init_active <= 1'b1;
      init_count  <= '0;
    end else if (init_active) begin
      init_count  <= init_count + 1'b1;
      init_active <= (init_count != INIT_W'(INIT_CYCLES - 1));
    end
  end

  assign busy     = init_active || clear;
  assign op_ready = !busy;

  // MAP PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_read_valid   <= 1'b0;
      op_decide_valid <= 1'b0;
    end else begin
      op_read_valid   <= op_valid && op_ready;
      op_decide_valid <= op_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid && op_ready) begin
      op_read.alloc <= op_alloc;
      op_read.drop  <= op_drop;
      op_read.entry <= op_entry;
    end
    if (op_read_valid) begin
      op_decide.alloc <= op_read.alloc;
      op_decide.drop  <= op_read.drop;
      op_decide.entry <= op_read.entry;
    end
  end

  // The read issued alongside the previous write returns old data, so the
  // previous write is forwarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_valid <= 1'b0;
    end else begin
      last_write_valid <= map_wr_req;
    end
  end

  always_ff @(posedge clk) begin
    if (map_wr_req) begin
      last_write_entry <= map_wr_addr;
      last_write_word  <= map_wr_data;
    end
  end

  assign map_current = (last_write_valid && (last_write_entry == op_decide.entry)) ?
      last_write_word : map_rdata;

  // DECISION
  always_comb begin
    free_pop       = 1'b0;
    free_push      = 1'b0;
    free_push_page = map_current.page;
    map_wr_req     = 1'b0;
    map_wr_addr    = op_decide.entry;
    map_wr_data    = map_current;
    result_mapped  = 1'b0;
    result_nopage  = 1'b0;
    result_page    = map_current.page;
    if (init_active) begin
      map_wr_req  = (init_count < INIT_W'(MAP_ENTRIES));
      map_wr_addr = ENTRY_W'(init_count);
      map_wr_data = '0;
    end else if (op_decide_valid) begin
      if (op_decide.alloc) begin
        if (map_current.mapped) begin
          result_mapped = 1'b1;
        end else if (!op_decide.drop) begin
          if (free_count != '0) begin
            free_pop           = 1'b1;
            result_mapped      = 1'b1;
            result_page        = free_head;
            map_wr_req         = 1'b1;
            map_wr_data.mapped = 1'b1;
            map_wr_data.page   = free_head;
          end else begin
            result_nopage = 1'b1;
          end
        end
      end else if (map_current.mapped) begin
        free_push          = 1'b1;
        map_wr_req         = 1'b1;
        map_wr_data.mapped = 1'b0;
      end
    end
  end

  // PAGE MAP COPIES
  // The master copy serves the operation pipeline, and each read lane has its own
  // copy so that every lane can translate one row per cycle.
  hfh_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(MAP_ENTRIES)
  ) u_map (
      .clk    (clk),
      .rd_req (op_read_valid),
      .rd_addr(op_read.entry),
      .rd_data(map_rdata),
      .wr_req (map_wr_req),
      .wr_addr(map_wr_addr),
      .wr_data(map_wr_data)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_map
    entry_t lane_rdata;

    hfh_ram_1r1w #(
        .WIDTH($bits(entry_t)),
        .DEPTH(MAP_ENTRIES)
    ) u_lane_map (
        .clk    (clk),
        .rd_req (lookup_valid[lane]),
        .rd_addr(lookup_entry[lane]),
        .rd_data(lane_rdata),
        .wr_req (map_wr_req),
        .wr_addr(map_wr_addr),
        .wr_data(map_wr_data)
    );

    assign lookup_mapped[lane] = lane_rdata.mapped;
    assign lookup_page[lane]   = lane_rdata.page;
  end

  // FREE LIST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_read_ptr  <= '0;
      free_write_ptr <= '0;
      free_count     <= '0;
    end else if (init_active) begin
      free_read_ptr  <= '0;
      free_write_ptr <= PAGE_W'(POOL_PAGES % NUM_PAGES);
      free_count     <= COUNT_W'(POOL_PAGES);
    end else begin
      if (free_pop) begin
        free_read_ptr <= next_page_ptr(free_read_ptr);
        free_count    <= free_count - 1'b1;
      end
      if (free_push) begin
        free_write_ptr <= next_page_ptr(free_write_ptr);
        free_count     <= free_count + 1'b1;
      end
    end
  end

  assign free_read_ptr_next = free_pop ? next_page_ptr(free_read_ptr) : free_read_ptr;

  always_comb begin
    free_wr_req  = free_push;
    free_wr_addr = free_write_ptr;
    free_wr_data = free_push_page;
    if (init_active) begin
      free_wr_req  = (init_count < INIT_W'(POOL_PAGES));
      free_wr_addr = PAGE_W'(init_count);
      free_wr_data = PAGE_W'(FIRST_PAGE + init_count);
    end
  end

  // The head is read every cycle. A push into the slot being read is forwarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_bypass <= 1'b0;
    end else begin
      free_bypass <= free_push && (free_write_ptr == free_read_ptr_next);
    end
  end

  always_ff @(posedge clk) begin
    if (free_push) begin
      free_bypass_page <= free_push_page;
    end
  end

  assign free_head = free_bypass ? free_bypass_page : free_rdata;

  hfh_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(NUM_PAGES)
  ) u_free_list (
      .clk    (clk),
      .rd_req (1'b1),
      .rd_addr(free_read_ptr_next),
      .rd_data(free_rdata),
      .wr_req (free_wr_req),
      .wr_addr(free_wr_addr),
      .wr_data(free_wr_data)
  );

endmodule
