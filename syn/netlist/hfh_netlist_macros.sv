// Simulation models of the ASAP7 SRAM and register-file macros for the synthesized netlist.

// SINGLE-PORT MODEL
// Read data is valid only in the cycle after a read and is inverted in every
// later cycle, as in the RAM wrapper's own model. An unknown enable, write
// enable or address on an enabled cycle corrupts the whole array, so that a
// netlist run started from X shows a macro driven before its controls are
// known.
module hfh_netlist_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] read_q;
  logic             read_fresh;

  always @(posedge clk) begin
    if (ce_in !== 1'b0 && (^{ce_in, we_in, addr_in} === 1'bx)) begin
      for (int row = 0; row < DEPTH; row++) mem[row] <= 'x;
      read_q <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      read_q <= mem[addr_in];
    end
    read_fresh <= ce_in && !we_in;
  end

  assign rd_out = read_fresh ? read_q : ~read_q;

endmodule

// REGISTER-FILE MODEL
// A read and a write of one address in the same cycle return the old data
// inverted, because the macro returns undefined data then.
module hfh_netlist_regfile #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] read_q;
  logic             read_fresh;

  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && (^{wen_in, waddr_in} === 1'bx)) begin
      for (int row = 0; row < DEPTH; row++) mem[row] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in !== 1'b0 && (^{ren_in, raddr_in} === 1'bx)) begin
      read_q <= 'x;
    end else if (ren_in) begin
      read_q <= (wen_in && waddr_in == raddr_in) ? ~mem[raddr_in] : mem[raddr_in];
    end
    read_fresh <= ren_in;
  end

  assign rdata_out = read_fresh ? read_q : ~read_q;

endmodule

// SRAM MACROS
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  hfh_netlist_ram_sp #(.WIDTH(256), .DEPTH(256)) u_model (.*);
endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  hfh_netlist_ram_sp #(.WIDTH(256), .DEPTH(64)) u_model (.*);
endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  hfh_netlist_ram_sp #(.WIDTH(39), .DEPTH(2048)) u_model (.*);
endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  hfh_netlist_ram_sp #(.WIDTH(32), .DEPTH(256)) u_model (.*);
endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  hfh_netlist_ram_sp #(.WIDTH(64), .DEPTH(128)) u_model (.*);
endmodule

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);
  hfh_netlist_ram_sp #(.WIDTH(34), .DEPTH(256)) u_model (.*);
endmodule

module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);
  hfh_netlist_ram_sp #(.WIDTH(21), .DEPTH(64)) u_model (.*);
endmodule

module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);
  hfh_netlist_ram_sp #(.WIDTH(25), .DEPTH(64)) u_model (.*);
endmodule

module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);
  hfh_netlist_ram_sp #(.WIDTH(28), .DEPTH(64)) u_model (.*);
endmodule

// REGISTER-FILE MACROS
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  hfh_netlist_regfile #(.WIDTH(64), .DEPTH(128)) u_model (.*);
endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  hfh_netlist_regfile #(.WIDTH(64), .DEPTH(64)) u_model (.*);
endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);
  hfh_netlist_regfile #(.WIDTH(46), .DEPTH(32)) u_model (.*);
endmodule
