// Two-port RAM wrapper with one read and one write port, read data one cycle after the request.
module hfh_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    // Read by the synthesis mapping only
    /* verilator lint_off UNUSEDPARAM */
    parameter bit MACRO = 1'b0,  // macros even for 4,096 bits or less
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_req,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_req,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

`ifdef SYNTHESIS
  // ASAP7 MACROS
  // Arrays of 4,096 bits or less stay in flops unless MACRO is set. Others
  // are tiled from the fakeregfile macro with the least total area for their
  // shape. Read data is then only valid in the cycle after the read, and a read
  // and a write to one address in the same cycle return undefined data.
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{64, 64, 46};
  localparam int unsigned MACRO_AREA[NUM_MACROS] = '{276, 230, 83};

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
      if (wr_req) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_req) begin
        rd_data <= mem[rd_addr];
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

    logic [PADDED_W-1:0] wr_data_padded;
    logic [TILE_ROWS-1:0][PADDED_W-1:0] tile_rdata;
    logic [SELECT_W-1:0] read_row;
    logic [SELECT_W-1:0] read_select;
    logic [SELECT_W-1:0] write_row;
    logic [TILE_ADDR_W-1:0] tile_rd_addr;
    logic [TILE_ADDR_W-1:0] tile_wr_addr;

    assign wr_data_padded = PADDED_W'(wr_data);
    assign tile_rd_addr   = TILE_ADDR_W'(rd_addr);
    assign tile_wr_addr   = TILE_ADDR_W'(wr_addr);

    if (TILE_ROWS > 1) begin : g_select
      assign read_row  = SELECT_W'(rd_addr >> TILE_ADDR_W);
      assign write_row = SELECT_W'(wr_addr >> TILE_ADDR_W);

      always_ff @(posedge clk) begin
        if (rd_req) begin
          read_select <= read_row;
        end
      end
    end else begin : g_single
      assign read_row    = '0;
      assign write_row   = '0;
      assign read_select = '0;
    end

    assign rd_data = tile_rdata[read_select][WIDTH-1:0];

    for (genvar tile_row = 0; tile_row < TILE_ROWS; tile_row++) begin : g_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = rd_req && (read_row == SELECT_W'(tile_row));
      assign write_enable = wr_req && (write_row == SELECT_W'(tile_row));

      for (genvar tile_col = 0; tile_col < TILE_COLS; tile_col++) begin : g_col
        logic [TILE_WIDTH-1:0] macro_wdata;
        logic [TILE_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wr_data_padded[TILE_WIDTH*tile_col+:TILE_WIDTH];
        assign tile_rdata[tile_row][TILE_WIDTH*tile_col+:TILE_WIDTH] = macro_rdata;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (tile_rd_addr),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (tile_wr_addr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (tile_rd_addr),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (tile_wr_addr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (tile_rd_addr),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (tile_wr_addr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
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

  // A read and a write to one address in the same cycle return the old data
  // inverted. The macro returns undefined data then, so a design that uses
  // such a read must fail in simulation too.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_req) begin
      mem[wr_addr] <= wr_data;
    end
  end

  logic [WIDTH-1:0] read_q;
  logic             read_fresh;

  always_ff @(posedge clk) begin
    if (rd_req) begin
      read_q <= (wr_req && (wr_addr == rd_addr)) ? ~mem[rd_addr] : mem[rd_addr];
    end
    read_fresh <= rd_req;
  end

  // A macro's read data is valid only in the cycle after the read, so a
  // macro-mapped instance garbles it in every later cycle.
  localparam bit MAPPED = MACRO || (WIDTH * DEPTH > 4096);

  assign rd_data = (MAPPED && !read_fresh) ? ~read_q : read_q;
`endif

endmodule
