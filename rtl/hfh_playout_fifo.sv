// Small flop FIFO with the two oldest entries visible and up to two pops per cycle.
module hfh_playout_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,  // power of two
    parameter int unsigned STORED_W = WIDTH,  // upper bits kept, the rest read as zero
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          push,
    // Bits below STORED_W are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  WIDTH-1:0]            push_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [        1:0]            pop,        // entries removed, 0 to 2
    output logic [COUNT_W-1:0]            count,
    output logic [        1:0][WIDTH-1:0] head
);

  localparam int unsigned ZERO_W = WIDTH - STORED_W;

  logic [DEPTH-1:0][STORED_W-1:0] entries_q;
  logic [PTR_W-1:0]               rd_ptr_q;
  logic [PTR_W-1:0]               wr_ptr_q;
  logic [PTR_W-1:0]               rd_ptr_second;

  assign rd_ptr_second = rd_ptr_q + 1'b1;

  if (ZERO_W == 0) begin : g_whole
    assign head[0] = entries_q[rd_ptr_q];
    assign head[1] = entries_q[rd_ptr_second];
  end else begin : g_upper
    assign head[0] = {entries_q[rd_ptr_q], ZERO_W'(0)};
    assign head[1] = {entries_q[rd_ptr_second], ZERO_W'(0)};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count    <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      rd_ptr_q <= rd_ptr_q + PTR_W'(pop);
      count    <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[wr_ptr_q] <= push_data[WIDTH-1-:STORED_W];
    end
  end

endmodule
