// Single-port RAM wrapper, one access per cycle, read data one cycle after the request.
module hfh_ram_sp #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 256,
    // Read by the synthesis mapping only
    /* verilator lint_off UNUSEDPARAM */
    parameter bit MACRO = 1'b0,  // macros even for 4,096 bits or less
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  // ASAP7 MACROS
  // Arrays of 4,096 bits or less stay in flops unless MACRO is set. Others
  // are tiled from the one-port fakeram7 macro with the least total area for
  // their shape. Read data is then only valid in the cycle after the read,
  // because a macro also drives its output on writes.
  localparam int unsigned NUM_MACROS = 9;
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{256, 64, 2048, 256, 128, 256, 64, 64, 64};
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{256, 256, 39, 32, 64, 34, 21, 25, 28};
  localparam int unsigned MACRO_AREA[NUM_MACROS] = '{2752, 1517, 3354, 344, 344, 366, 57, 68, 76};

  function automatic int unsigned pick_macro();
    int unsigned best;
    longint unsigned best_area;
    best = 0;
    best_area = '1;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      longint unsigned area;
      area = longint'((DEPTH + MACRO_DEPTH[macro] - 1) / MACRO_DEPTH[macro]) *
          longint'((WIDTH + MACRO_WIDTH[macro] - 1) / MACRO_WIDTH[macro]) *
          longint'(MACRO_AREA[macro]);
      if (area < best_area) begin
        best = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (!MACRO && (WIDTH * DEPTH <= 4096)) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (req && write) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (req && !write) begin
        rdata <= mem[addr];
      end
    end
  end else begin : g_macros
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned SELECT_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned PADDED_W = TILE_COLS * TILE_WIDTH;

    logic [PADDED_W-1:0] wdata_padded;
    logic [TILE_ROWS-1:0][PADDED_W-1:0] tile_rdata;
    logic [SELECT_W-1:0] address_row;
    logic [SELECT_W-1:0] read_row;
    logic [TILE_ADDR_W-1:0] tile_addr;

    assign wdata_padded = PADDED_W'(wdata);
    assign tile_addr = TILE_ADDR_W'(addr);

    if (TILE_ROWS > 1) begin : g_select
      assign address_row = SELECT_W'(addr >> TILE_ADDR_W);

      always_ff @(posedge clk) begin
        if (req && !write) begin
          read_row <= address_row;
        end
      end
    end else begin : g_single
      assign address_row = '0;
      assign read_row = '0;
    end

    assign rdata = tile_rdata[read_row][WIDTH-1:0];

    for (genvar tile_row = 0; tile_row < TILE_ROWS; tile_row++) begin : g_row
      logic enable;

      assign enable = req && (address_row == SELECT_W'(tile_row));

      for (genvar tile_col = 0; tile_col < TILE_COLS; tile_col++) begin : g_col
        logic [TILE_WIDTH-1:0] macro_wdata;
        logic [TILE_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wdata_padded[TILE_WIDTH*tile_col+:TILE_WIDTH];
        assign tile_rdata[tile_row][TILE_WIDTH*tile_col+:TILE_WIDTH] = macro_rdata;

        case (MACRO)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (enable),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end
    end
  end
`else
  // BEHAVIORAL MODEL
  // MACRO only steers the synthesis mapping
  if (MACRO != 1'b0 && MACRO != 1'b1) begin : g_macro_flag
    $error("MACRO is a flag");
  end

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (req && write) begin
      mem[addr] <= wdata;
    end
  end

  logic [WIDTH-1:0] read_q;
  logic             read_fresh;

  always_ff @(posedge clk) begin
    if (req && !write) begin
      read_q <= mem[addr];
    end
    read_fresh <= req && !write;
  end

  // A macro's read data is valid only in the cycle after the read, so a
  // macro-mapped instance garbles it in every later cycle.
  localparam bit MAPPED = MACRO || (WIDTH * DEPTH > 4096);

  assign rdata = (MAPPED && !read_fresh) ? ~read_q : read_q;
`endif

endmodule
