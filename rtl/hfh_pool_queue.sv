// Small request queue in flops with a registered head.
module hfh_pool_queue #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    output logic [  WIDTH-1:0] popped_data,  // entry popped in the previous cycle
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] popped_ptr;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= push_data;
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr   <= '0;
      write_ptr  <= '0;
      popped_ptr <= '0;
      count      <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr   <= next_ptr(read_ptr);
        popped_ptr <= read_ptr;
      end
      if (push != pop) begin
        count <= push ? count + 1'b1 : count - 1'b1;
      end
    end
  end

  // A popped entry is read once more in the next cycle. Pushes only come while
  // the queue has room before the pop, so its slot is not written until then.
  assign head_valid  = (count != '0);
  assign head_data   = entries[read_ptr];
  assign popped_data = entries[popped_ptr];

endmodule
