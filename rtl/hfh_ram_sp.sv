// Single-port RAM wrapper, one access per cycle, read data one cycle after the request.
module hfh_ram_sp #(
  parameter int unsigned WIDTH = 256,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              req,
  input  logic              write,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

  // BEHAVIORAL MODEL
  logic [WIDTH-1:0] mem [DEPTH];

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

endmodule
