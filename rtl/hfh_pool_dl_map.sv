// Downlink page map, free list and page allocation of the page buffer.
module hfh_pool_dl_map #(
    parameter  int unsigned NUM_PAGES   = 1024,
    parameter  int unsigned FIRST_PAGE  = 136,                    // pages below are uplink rings
    parameter  int unsigned MAP_ENTRIES = 2048,
    parameter  int unsigned NUM_LANES   = 2,
    parameter  int unsigned MAP_PACK    = 16,                     // map entries per RAM word
    parameter  int unsigned FREE_PACK   = 8,                      // free list pages per RAM word
    localparam int unsigned PAGE_W      = $clog2(NUM_PAGES),
    localparam int unsigned RUN_W       = $clog2(FREE_PACK + 1),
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
    input  logic [  RUN_W-1:0] op_count,       // entries freed from op_entry on, in one word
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

  localparam int unsigned MAP_WORDS = MAP_ENTRIES / MAP_PACK;
  localparam int unsigned SLOT_W = $clog2(MAP_PACK);
  localparam int unsigned WORD_W = ENTRY_W - SLOT_W;
  localparam int unsigned FREE_SLOT_W = $clog2(FREE_PACK);
  localparam int unsigned FREE_WORD_W = PAGE_W - FREE_SLOT_W;
  localparam int unsigned FREE_WORDS = NUM_PAGES / FREE_PACK;
  localparam int unsigned FREE_INIT_WORDS = (POOL_PAGES + FREE_PACK - 1) / FREE_PACK;
  localparam int unsigned INIT_CYCLES = (MAP_WORDS > FREE_INIT_WORDS) ? MAP_WORDS : FREE_INIT_WORDS;
  localparam int unsigned INIT_W = $clog2(INIT_CYCLES + 1);

  typedef struct packed {
    logic              mapped;
    logic [PAGE_W-1:0] page;
  } entry_t;

  typedef struct packed {entry_t [MAP_PACK-1:0] entry;} map_word_t;

  typedef struct packed {logic [FREE_PACK-1:0][PAGE_W-1:0] page;} free_word_t;

  typedef struct packed {
    logic               alloc;
    logic               drop;
    logic [ENTRY_W-1:0] entry;
    logic [RUN_W-1:0]   count;
  } op_t;

  logic                         init_active;
  logic       [     INIT_W-1:0] init_count;
  op_t                          op_read;  // map read issued
  op_t                          op_decide;  // map data back
  logic                         op_read_valid;
  logic                         op_decide_valid;
  map_word_t                    map_rdata;
  map_word_t                    map_word_current;
  entry_t                       map_current;
  logic                         last_write_valid;
  logic       [     WORD_W-1:0] last_write_addr;
  map_word_t                    last_write_data;
  logic       [     WORD_W-1:0] decide_word;
  logic                         entry_write;  // the decision changes its entries
  entry_t                       entry_next;  // first entry of the operation
  map_word_t                    map_word_next;
  logic       [     SLOT_W:0]   free_entry_slot [FREE_PACK];  // entries of a free in its word

  logic                         map_wr_req;
  logic       [     WORD_W-1:0] map_wr_addr;
  map_word_t                    map_wr_data;

  logic       [     PAGE_W-1:0] free_read_ptr;
  logic       [     PAGE_W-1:0] free_read_ptr_next;
  logic       [     PAGE_W-1:0] free_write_ptr;
  free_word_t                   free_rdata;
  free_word_t                   free_fill;  // word holding the tail, as last written
  free_word_t                   free_fill_next;
  logic       [     PAGE_W-1:0] free_head;
  logic                         free_bypass;
  logic       [      RUN_W-1:0] free_push_count;
  free_word_t                   free_push_pages;
  logic                         free_pop;
  logic                         free_wr_req;
  logic       [FREE_WORD_W-1:0] free_wr_addr;
  free_word_t                   free_carry;  // pages past the last word written
  free_word_t                   free_carry_next;
  logic       [      RUN_W-1:0] free_carry_count;
  logic       [      RUN_W-1:0] free_carry_count_next;
  logic                         free_carry_hit;
  logic       [  FREE_SLOT_W:0] free_push_slot  [FREE_PACK];  // slots of the pushes from the tail

  function automatic logic [PAGE_W-1:0] step_page_ptr(input logic [PAGE_W-1:0] ptr,
                                                      input logic [RUN_W-1:0] step);
    logic [PAGE_W:0] sum;
    sum = (PAGE_W + 1)'(ptr) + (PAGE_W + 1)'(step);
    return (sum >= (PAGE_W + 1)'(NUM_PAGES)) ? PAGE_W'(sum - (PAGE_W + 1)'(NUM_PAGES)) :
        PAGE_W'(sum);
  endfunction

  // INITIALIZATION
  // Every map word is cleared and the free list is rebuilt from scratch, so a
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

  assign busy = init_active || clear;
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
      op_read.count <= op_count;
    end
    if (op_read_valid) begin
      op_decide <= op_read;
    end
  end

  // A read issued alongside a write to its word returns old or undefined data,
  // so the last written word is forwarded to the decision and to the lanes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_valid <= 1'b0;
    end else begin
      last_write_valid <= map_wr_req;
    end
  end

  always_ff @(posedge clk) begin
    if (map_wr_req) begin
      last_write_addr <= map_wr_addr;
      last_write_data <= map_wr_data;
    end
  end

  assign decide_word = op_decide.entry[ENTRY_W-1:SLOT_W];
  assign map_word_current = (last_write_valid && (last_write_addr == decide_word)) ?
      last_write_data : map_rdata;
  assign map_current = map_word_current.entry[op_decide.entry[SLOT_W-1:0]];

  // DECISION
  // A free clears every mapped entry of its range and pushes their pages in
  // entry order. The range never leaves its word, and entries past the word
  // end are ignored.
  always_comb begin
    for (int unsigned index = 0; index < FREE_PACK; index++) begin
      free_entry_slot[index] = (SLOT_W + 1)'(op_decide.entry[SLOT_W-1:0]) + (SLOT_W + 1)'(index);
    end
  end

  always_comb begin
    free_pop        = 1'b0;
    free_push_count = '0;
    free_push_pages = '0;
    entry_write     = 1'b0;
    entry_next      = map_current;
    map_word_next   = map_word_current;
    result_mapped   = 1'b0;
    result_nopage   = 1'b0;
    result_page     = map_current.page;
    if (!init_active && op_decide_valid) begin
      if (op_decide.alloc) begin
        if (map_current.mapped) begin
          result_mapped = 1'b1;
        end else if (!op_decide.drop) begin
          if (free_count != '0) begin
            free_pop          = 1'b1;
            result_mapped     = 1'b1;
            result_page       = free_head;
            entry_write       = 1'b1;
            entry_next.mapped = 1'b1;
            entry_next.page   = free_head;
          end else begin
            result_nopage = 1'b1;
          end
        end
        map_word_next.entry[op_decide.entry[SLOT_W-1:0]] = entry_next;
      end else begin
        entry_next.mapped = 1'b0;
        for (int unsigned index = 0; index < FREE_PACK; index++) begin
          if ((index < 32'(op_decide.count)) &&
              (free_entry_slot[index] < (SLOT_W + 1)'(MAP_PACK)) &&
              map_word_current.entry[SLOT_W'(free_entry_slot[index])].mapped) begin
            free_push_pages.page[free_push_count] =
                map_word_current.entry[SLOT_W'(free_entry_slot[index])].page;
            free_push_count = free_push_count + 1'b1;
            entry_write = 1'b1;
            map_word_next.entry[SLOT_W'(free_entry_slot[index])].mapped = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    map_wr_req  = entry_write;
    map_wr_addr = decide_word;
    map_wr_data = map_word_next;
    if (init_active) begin
      map_wr_req  = (init_count < INIT_W'(MAP_WORDS));
      map_wr_addr = WORD_W'(init_count);
      map_wr_data = '0;
    end
  end

  // PAGE MAP COPIES
  // A word holds MAP_PACK entries, and every write is a whole word from the
  // decision. The master copy serves parser writes, sweep frees and flushes.
  // Each playout lane translates up to one row per cycle, which is up to 174
  // lookups in a BF against 87 reads of one copy, so each lane keeps a copy.
  hfh_ram_1r1w #(
      .WIDTH($bits(map_word_t)),
      .DEPTH(MAP_WORDS)
  ) u_map (
      .clk    (clk),
      .rd_req (op_read_valid),
      .rd_addr(op_read.entry[ENTRY_W-1:SLOT_W]),
      .rd_data(map_rdata),
      .wr_req (map_wr_req),
      .wr_addr(map_wr_addr),
      .wr_data(map_wr_data)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_map
    map_word_t              lane_rdata;
    map_word_t              lane_word;
    entry_t                 lane_entry;
    logic                   lane_forward;
    logic      [SLOT_W-1:0] lane_slot;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_forward <= 1'b0;
      end else begin
        lane_forward <= lookup_valid[lane] && map_wr_req &&
            (lookup_entry[lane][ENTRY_W-1:SLOT_W] == map_wr_addr);
      end
    end

    always_ff @(posedge clk) begin
      if (lookup_valid[lane]) begin
        lane_slot <= lookup_entry[lane][SLOT_W-1:0];
      end
    end

    hfh_ram_1r1w #(
        .WIDTH($bits(map_word_t)),
        .DEPTH(MAP_WORDS)
    ) u_lane_map (
        .clk    (clk),
        .rd_req (lookup_valid[lane]),
        .rd_addr(lookup_entry[lane][ENTRY_W-1:SLOT_W]),
        .rd_data(lane_rdata),
        .wr_req (map_wr_req),
        .wr_addr(map_wr_addr),
        .wr_data(map_wr_data)
    );

    assign lane_word           = lane_forward ? last_write_data : lane_rdata;
    assign lane_entry          = lane_word.entry[lane_slot];
    assign lookup_mapped[lane] = lane_entry.mapped;
    assign lookup_page[lane]   = lane_entry.page;
  end

  // FREE LIST
  // A ring of pages packed FREE_PACK to a word. Every push writes the whole
  // tail word, so no write mask is needed. Pushes that run past the end of
  // their word leave the rest in the carry, which the next push writes with
  // its own pages, so the RAM holds every pushed page except those in the carry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_read_ptr    <= '0;
      free_write_ptr   <= '0;
      free_count       <= '0;
      free_carry_count <= '0;
    end else if (init_active) begin
      free_read_ptr    <= '0;
      free_write_ptr   <= PAGE_W'(POOL_PAGES % NUM_PAGES);
      free_count       <= COUNT_W'(POOL_PAGES);
      free_carry_count <= '0;
    end else begin
      free_read_ptr    <= free_read_ptr_next;
      free_write_ptr   <= step_page_ptr(free_write_ptr, free_push_count);
      free_count       <= free_count + COUNT_W'(free_push_count) - COUNT_W'(free_pop);
      free_carry_count <= free_carry_count_next;
    end
  end

  assign free_read_ptr_next = step_page_ptr(free_read_ptr, RUN_W'(free_pop));

  always_comb begin
    for (int unsigned index = 0; index < FREE_PACK; index++) begin
      free_push_slot[index] = (FREE_SLOT_W + 1)'(free_write_ptr[FREE_SLOT_W-1:0]) +
          (FREE_SLOT_W + 1)'(index);
    end
  end

  always_comb begin
    free_wr_req           = (free_push_count != '0);
    free_wr_addr          = free_write_ptr[PAGE_W-1:FREE_SLOT_W];
    free_fill_next        = free_fill;
    free_carry_next       = free_carry;
    free_carry_count_next = free_carry_count;
    for (int unsigned index = 0; index < FREE_PACK; index++) begin
      if (index < 32'(free_carry_count)) begin
        free_fill_next.page[index] = free_carry.page[index];
      end
    end
    if (free_push_count != '0) begin
      free_carry_count_next = '0;
    end
    for (int unsigned index = 0; index < FREE_PACK; index++) begin
      if (index < 32'(free_push_count)) begin
        if (free_push_slot[index] < (FREE_SLOT_W + 1)'(FREE_PACK)) begin
          free_fill_next.page[FREE_SLOT_W'(free_push_slot[index])] = free_push_pages.page[index];
        end else begin
          free_carry_next.page[FREE_SLOT_W'(free_push_slot[index])] = free_push_pages.page[index];
          free_carry_count_next =
              RUN_W'(free_push_slot[index] - (FREE_SLOT_W + 1)'(FREE_PACK)) + 1'b1;
        end
      end
    end
    if (init_active) begin
      free_wr_req  = (init_count < INIT_W'(FREE_INIT_WORDS));
      free_wr_addr = FREE_WORD_W'(init_count);
      for (int unsigned slot_index = 0; slot_index < FREE_PACK; slot_index++) begin
        free_fill_next.page[slot_index] = PAGE_W'(FIRST_PAGE + FREE_PACK * 32'(init_count) +
                                                 slot_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (free_wr_req) begin
      free_fill <= free_fill_next;
    end
    free_carry <= free_carry_next;
  end

  // The head word is read every cycle. A word written in the same cycle is
  // taken from the fill register instead, and pages still in the carry from
  // the carry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_bypass <= 1'b0;
    end else begin
      free_bypass <= free_wr_req && (free_wr_addr == free_read_ptr_next[PAGE_W-1:FREE_SLOT_W]);
    end
  end

  assign free_carry_hit = (free_carry_count != '0) &&
      (free_read_ptr[PAGE_W-1:FREE_SLOT_W] == free_write_ptr[PAGE_W-1:FREE_SLOT_W]);

  always_comb begin
    if (free_carry_hit) begin
      free_head = free_carry.page[free_read_ptr[FREE_SLOT_W-1:0]];
    end else if (free_bypass) begin
      free_head = free_fill.page[free_read_ptr[FREE_SLOT_W-1:0]];
    end else begin
      free_head = free_rdata.page[free_read_ptr[FREE_SLOT_W-1:0]];
    end
  end

  hfh_ram_1r1w #(
      .WIDTH($bits(free_word_t)),
      .DEPTH(FREE_WORDS)
  ) u_free_list (
      .clk    (clk),
      .rd_req (1'b1),
      .rd_addr(free_read_ptr_next[PAGE_W-1:FREE_SLOT_W]),
      .rd_data(free_rdata),
      .wr_req (free_wr_req),
      .wr_addr(free_wr_addr),
      .wr_data(free_fill_next)
  );

endmodule
