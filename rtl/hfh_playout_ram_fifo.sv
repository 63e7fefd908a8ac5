// FIFO kept in a register-file macro, one push and one pop per cycle, head shown from the RAM output.
module hfh_playout_ram_fifo #(
    parameter  int unsigned WIDTH   = 256,
    parameter  int unsigned DEPTH   = 8,                 // power of two
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic             head_valid,
    output logic [WIDTH-1:0] head
);

  // An entry is read one cycle after it is written, so a push reaches the
  // head two cycles later. The head is the RAM's read data. A head that is not
  // popped is read again, because the macro holds its read data for one cycle
  // only.
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [COUNT_W-1:0] stored_q;  // written and not yet read
  logic               read;
  logic               head_read;
  logic [  PTR_W-1:0] head_addr;

  assign read      = (stored_q != '0) && (!head_valid || pop);
  assign head_read = read || (head_valid && !pop);
  assign head_addr = read ? rd_ptr_q : rd_ptr_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
      stored_q   <= '0;
      head_valid <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + COUNT_W'(push) - COUNT_W'(read);
      if (read) begin
        head_valid <= 1'b1;
      end else if (pop) begin
        head_valid <= 1'b0;
      end
    end
  end

  hfh_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MACRO(1'b1)
  ) u_ram (
      .clk    (clk),
      .rd_req (head_read),
      .rd_addr(head_addr),
      .rd_data(head),
      .wr_req (push),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data)
  );

endmodule
