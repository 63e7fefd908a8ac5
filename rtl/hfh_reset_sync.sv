// Reset synchronizer, asserts asynchronously and releases after two clock edges.
module hfh_reset_sync (
  input  logic clk,
  input  logic rst_n,
  output logic rst_n_sync
);

  logic rst_n_meta;
  logic rst_n_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_meta    <= 1'b0;
      rst_n_release <= 1'b0;
    end else begin
      rst_n_meta    <= 1'b1;
      rst_n_release <= rst_n_meta;
    end
  end

  // The input is gated in as well, so the output is low from time zero when
  // rst_n starts low and no falling edge has reached the flops yet.
  assign rst_n_sync = rst_n_release && rst_n;

endmodule
