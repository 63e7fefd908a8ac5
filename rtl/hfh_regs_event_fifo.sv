// Small flop FIFO that queues counter events of one source.
module hfh_regs_event_fifo #(
  parameter int unsigned WIDTH = 10,
  parameter int unsigned DEPTH = 8,
  parameter int unsigned RESERVE = 5,  // entries kept for events already in flight
  localparam int unsigned PTR_W = $clog2(DEPTH)
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             flush,
  input  logic             push,
  input  logic [WIDTH-1:0] push_data,
  input  logic             pop,
  output logic [WIDTH-1:0] pop_data,
  output logic             empty,
  output logic             full,
  output logic             room
);

  logic [WIDTH-1:0] slots [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W:0]   count;

  assign empty    = (count == '0);
  assign full     = (count == (PTR_W + 1)'(DEPTH));
  assign room     = (count <= (PTR_W + 1)'(DEPTH - RESERVE));
  assign pop_data = slots[read_ptr];

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else if (flush) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + PTR_W'(1'b1);
      end
      if (pop) begin
        read_ptr <= read_ptr + PTR_W'(1'b1);
      end
      if (push && !pop) begin
        count <= count + (PTR_W + 1)'(1'b1);
      end else if (pop && !push) begin
        count <= count - (PTR_W + 1)'(1'b1);
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (push && !flush) begin
      slots[write_ptr] <= push_data;
    end
  end

endmodule
