// Formal harness of the downlink page map and free list at a small size.
module hfh_pool_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       op_valid,
    input logic       op_alloc,
    input logic       op_drop,
    input logic [1:0] op_entry,
    input logic [1:0] op_count
);

  localparam int unsigned NUM_PAGES = 8;
  localparam int unsigned FIRST_PAGE = 2;
  localparam int unsigned MAP_ENTRIES = 4;
  localparam int unsigned MAP_PACK = 2;
  localparam int unsigned FREE_PACK = 2;
  localparam int unsigned POOL_PAGES = NUM_PAGES - FIRST_PAGE;

  logic       busy;
  logic       op_ready;
  logic       result_mapped;
  logic       result_nopage;
  logic [2:0] result_page;
  logic       lookup_mapped;
  logic       result_valid;
  logic       result_alloc;
  logic [2:0] lookup_page;
  logic [3:0] free_count;
  logic       alloc_valid;
  logic [2:0] alloc_page;
  logic [1:0] release_count;
  logic [1:0][2:0] release_pages;
  logic       map_write_valid;
  logic [1:0] map_write_entry;
  logic       map_write_mapped;
  logic [2:0] map_write_page;
  logic [1:0] map_write_count;

  hfh_pool_dl_map #(
      .NUM_PAGES  (NUM_PAGES),
      .FIRST_PAGE (FIRST_PAGE),
      .MAP_ENTRIES(MAP_ENTRIES),
      .NUM_LANES  (1),
      .MAP_PACK   (MAP_PACK),
      .FREE_PACK  (FREE_PACK)
  ) u_dl_map (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .busy         (busy),
      .op_valid     (op_valid),
      .op_ready     (op_ready),
      .op_alloc     (op_alloc),
      .op_drop      (op_drop),
      .op_entry     (op_entry),
      .op_count     (op_count),
      .result_mapped(result_mapped),
      .result_nopage(result_nopage),
      .result_page  (result_page),
      .lookup_valid (1'b0),
      .lookup_entry ('0),
      .lookup_mapped(lookup_mapped),
      .lookup_page  (lookup_page),
      .free_count   (free_count)
  );

  // EVENTS INSIDE THE PAGE MAP
  assign result_valid     = u_dl_map.op_decide_valid;
  assign result_alloc     = u_dl_map.op_decide.alloc;
  assign alloc_valid      = u_dl_map.free_pop;
  assign alloc_page       = u_dl_map.free_head;
  assign release_count    = u_dl_map.free_push_count;
  assign release_pages    = u_dl_map.free_push_pages;
  assign map_write_valid  = u_dl_map.entry_write;
  assign map_write_entry  = u_dl_map.op_decide.entry;
  assign map_write_mapped = u_dl_map.entry_next.mapped;
  assign map_write_page   = u_dl_map.entry_next.page;
  assign map_write_count  = u_dl_map.op_decide.count;

  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume ((op_count != '0) && (op_count <= 2'(FREE_PACK)));
  end

  // SHADOW STATE
  logic [  NUM_PAGES-1:0] page_free;
  logic [MAP_ENTRIES-1:0] entry_mapped;
  logic [            2:0] entry_page                                            [MAP_ENTRIES];
  logic [            1:0] entry_read;  // entry of the operation reading the map
  logic [            1:0] entry_decide;  // entry of the operation deciding
  logic [            3:0] mapped_count;
  logic [            3:0] free_total;

  always_ff @(posedge clk) begin
    entry_read   <= op_entry;
    entry_decide <= entry_read;
    if (busy) begin
      page_free    <= 8'b1111_1100;
      entry_mapped <= '0;
    end else begin
      if (alloc_valid) begin
        page_free[alloc_page] <= 1'b0;
      end
      for (int index = 0; index < FREE_PACK; index++) begin
        if (index < int'(release_count)) begin
          page_free[release_pages[index]] <= 1'b1;
        end
      end
      if (map_write_valid) begin
        if (map_write_mapped) begin
          entry_mapped[map_write_entry] <= 1'b1;
          entry_page[map_write_entry]   <= map_write_page;
        end else begin
          for (int index = 0; index < FREE_PACK; index++) begin
            if ((index < int'(map_write_count)) &&
                (int'(map_write_entry[0]) + index < MAP_PACK)) begin
              entry_mapped[map_write_entry+2'(index)] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    mapped_count = '0;
    free_total   = '0;
    for (int entry = 0; entry < MAP_ENTRIES; entry++) begin
      mapped_count = mapped_count + 4'(entry_mapped[entry]);
    end
    for (int page = 0; page < NUM_PAGES; page++) begin
      free_total = free_total + 4'(page_free[page]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n && !busy) begin
      // page conservation
      assert (free_count + mapped_count == 4'(POOL_PAGES));
      assert (free_total == free_count);

      // no double free, and pages are only taken from the free ones
      for (int index = 0; index < FREE_PACK; index++) begin
        if (index < int'(release_count)) begin
          assert (!page_free[release_pages[index]]);
          if (index > 0) begin
            assert (release_pages[index] != release_pages[0]);
          end
        end
      end
      if (alloc_valid) begin
        assert (page_free[alloc_page]);
      end

      // no page mapped twice, and a mapped page is never free
      for (int first = 0; first < MAP_ENTRIES; first++) begin
        if (entry_mapped[first]) begin
          assert (!page_free[entry_page[first]]);
          assert (entry_page[first] >= 3'(FIRST_PAGE));
        end
        for (int second = first + 1; second < MAP_ENTRIES; second++) begin
          assert (!(entry_mapped[first] && entry_mapped[second] &&
                    (entry_page[first] == entry_page[second])));
        end
      end

      // translations agree with the shadow map
      if (result_valid && result_alloc && result_mapped && !alloc_valid) begin
        assert (entry_mapped[entry_decide] && (entry_page[entry_decide] == result_page));
      end
      if (result_valid && result_alloc && !result_mapped) begin
        assert (!entry_mapped[entry_decide]);
      end
      if (result_nopage) begin
        assert (free_count == '0);
      end
    end
  end

  // INDUCTIVE STRENGTHENING
  // These tie the RAM contents and the pipeline registers to the shadow, so
  // that the properties above can be proved by induction.
  localparam int unsigned MAP_WORDS = MAP_ENTRIES / MAP_PACK;
  localparam int unsigned FREE_INIT_WORDS = (POOL_PAGES + FREE_PACK - 1) / FREE_PACK;
  localparam int unsigned INIT_CYCLES = (MAP_WORDS > FREE_INIT_WORDS) ? MAP_WORDS : FREE_INIT_WORDS;

  logic [3:0] map_word    [MAP_ENTRIES];
  logic [2:0] free_word   [  NUM_PAGES];
  logic [2:0] free_slot   [  NUM_PAGES];
  logic [3:0] decide_word;
  logic [1:0] fill_word;
  logic       fill_slot;

  always_comb begin
    for (int unsigned entry = 0; entry < MAP_ENTRIES; entry++) begin
      map_word[entry] = u_dl_map.u_map.g_flops.mem[entry/MAP_PACK][4*(entry%MAP_PACK)+:4];
    end
    for (int unsigned slot = 0; slot < NUM_PAGES; slot++) begin
      free_word[slot] = u_dl_map.u_free_list.g_flops.mem[slot/FREE_PACK][3*(slot%FREE_PACK)+:3];
      if ((slot / FREE_PACK == int'(u_dl_map.free_write_ptr[2:1])) &&
          (slot % FREE_PACK < int'(u_dl_map.free_carry_count))) begin
        free_word[slot] = u_dl_map.free_carry.page[slot%FREE_PACK];
      end
      free_slot[slot] = 3'(u_dl_map.free_read_ptr + 3'(slot));
    end
    decide_word = u_dl_map.map_current;
    fill_word   = u_dl_map.free_write_ptr[2:1];
    fill_slot   = u_dl_map.free_write_ptr[0];
  end

  always_comb begin
    if (started && rst_n && u_dl_map.init_active) begin
      assert (u_dl_map.init_count < 3'(INIT_CYCLES));
      assert (!u_dl_map.op_read_valid);
      if (u_dl_map.init_count != '0) begin
        assert (!u_dl_map.op_decide_valid);
        assert (u_dl_map.free_read_ptr == '0);
        assert (u_dl_map.free_write_ptr == 3'(POOL_PAGES));
        assert (free_count == 4'(POOL_PAGES));
        assert (u_dl_map.free_carry_count == '0);
      end
      if (u_dl_map.init_count > 1) begin
        assert (!u_dl_map.free_bypass);
      end
      for (int unsigned entry = 0; entry < MAP_ENTRIES; entry++) begin
        if (entry / MAP_PACK < u_dl_map.init_count) begin
          assert (!map_word[entry][3]);
        end
      end
      for (int unsigned slot = 0; slot < POOL_PAGES; slot++) begin
        if (slot / FREE_PACK < u_dl_map.init_count) begin
          assert (free_word[slot] == 3'(FIRST_PAGE + slot));
        end
      end
    end
    if (started && rst_n && !busy) begin
      assert (u_dl_map.free_write_ptr == 3'(u_dl_map.free_read_ptr + 3'(free_count)));
      assert (u_dl_map.free_head == free_word[u_dl_map.free_read_ptr]);
      assert (u_dl_map.free_carry_count < 2'(FREE_PACK));
      if (u_dl_map.free_carry_count != '0) begin
        assert (32'(fill_slot) == 32'(u_dl_map.free_carry_count));
      end else if (fill_slot) begin
        assert (u_dl_map.free_fill.page[0] == free_word[{fill_word, 1'b0}]);
      end
      for (int unsigned entry = 0; entry < MAP_ENTRIES; entry++) begin
        assert (map_word[entry][3] == entry_mapped[entry]);
        if (entry_mapped[entry]) begin
          assert (map_word[entry][2:0] == entry_page[entry]);
        end
      end
      if (u_dl_map.last_write_valid) begin
        assert (u_dl_map.u_map.g_flops.mem[u_dl_map.last_write_addr] == u_dl_map.last_write_data);
      end
      if (u_dl_map.op_decide_valid) begin
        assert (decide_word == map_word[u_dl_map.op_decide.entry]);
        for (int unsigned entry = 0; entry < MAP_ENTRIES; entry++) begin
          if (entry / MAP_PACK == int'(u_dl_map.decide_word)) begin
            assert (u_dl_map.map_word_current.entry[entry%MAP_PACK] == map_word[entry]);
          end
        end
      end
      for (int unsigned first = 0; first < NUM_PAGES; first++) begin
        if (first < free_count) begin
          assert (page_free[free_word[free_slot[first]]]);
          for (int unsigned second = first + 1; second < NUM_PAGES; second++) begin
            if (second < free_count) begin
              assert (free_word[free_slot[first]] != free_word[free_slot[second]]);
            end
          end
        end
      end
      for (int unsigned page = 0; page < FIRST_PAGE; page++) begin
        assert (!page_free[page]);
      end
    end
  end

endmodule
