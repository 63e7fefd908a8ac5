// One bank of the page buffer with its fixed-priority arbiter.
module hfh_pool_bank
  import hfh_pkg::*;
#(
    parameter int unsigned                   NUM_CLIENTS   = 9,
    parameter int unsigned                   RMW_CLIENT    = 6,
    parameter logic        [NUM_CLIENTS-1:0] WRITE_CLIENTS = '1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_CLIENTS-1:0]                 client_request,
    input  logic [NUM_CLIENTS-1:0]                 client_write,
    input  logic [NUM_CLIENTS-1:0][BANK_ROW_W-1:0] client_bank_row,
    input  logic [NUM_CLIENTS-1:0][     ROW_W-1:0] client_popped_data,
    output logic [NUM_CLIENTS-1:0]                 client_grant,

    // SHARED READ-MODIFY-WRITE
    input logic                  rmw_combine,
    input logic                  rmw_partial,
    input logic                  rmw_writeback,           // this bank's write-back cycle
    input logic [BANK_ROW_W-1:0] rmw_writeback_bank_row,
    input logic [     ROW_W-1:0] rmw_writeback_data,

    output logic [ROW_W-1:0] bank_rdata
);

  localparam int unsigned WINNER_W = $clog2(NUM_CLIENTS);

  logic [NUM_CLIENTS-1:0] request_masked;
  logic                   granted;
  logic [   WINNER_W-1:0] winner;
  logic                   combining;  // grant folded into a row in flight
  logic                   winner_read;

  logic                   ram_req;
  logic                   ram_write;
  logic [ BANK_ROW_W-1:0] ram_addr;
  logic [NUM_CLIENTS-1:0] ram_source;  // one-hot writing client, none for the write-back
  logic [      ROW_W-1:0] ram_wdata;

  // ARBITRATION
  // The write-back takes the bank for its cycle, and only a write folded into
  // a row in flight may be granted beside it.
  always_comb begin
    request_masked = client_request;
    if (rmw_writeback) begin
      request_masked = '0;
      request_masked[RMW_CLIENT] = client_request[RMW_CLIENT] && rmw_combine;
    end
  end

  always_comb begin
    granted = 1'b0;
    winner  = '0;
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      if (request_masked[client] && !granted) begin
        granted = 1'b1;
        winner  = WINNER_W'(client);
      end
    end
  end

  always_comb begin
    client_grant = '0;
    client_grant[winner] = granted;
  end

  assign combining   = granted && (winner == WINNER_W'(RMW_CLIENT)) && rmw_combine;
  assign winner_read = !client_write[winner] || ((winner == WINNER_W'(RMW_CLIENT)) && rmw_partial);

  // RAM INPUT REGISTERS
  // Write data is not registered here. The bank takes it from the granted
  // client's queue entry, which stays in place for the cycle after its pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_req <= 1'b0;
    end else begin
      ram_req <= (granted && !combining) || rmw_writeback;
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_writeback) begin
      ram_write  <= 1'b1;
      ram_addr   <= rmw_writeback_bank_row;
      ram_source <= '0;
    end else if (granted && !combining) begin
      ram_write  <= !winner_read;
      ram_addr   <= client_bank_row[winner];
      ram_source <= client_grant & WRITE_CLIENTS;
    end
  end

  // WRITE DATA
  // An AND-OR over the writing clients only, because this select is repeated
  // for every bank and row bit.
  always_comb begin
    ram_wdata = (ram_source == '0) ? rmw_writeback_data : '0;
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      if (WRITE_CLIENTS[client]) begin
        ram_wdata = ram_wdata | (client_popped_data[client] & {ROW_W{ram_source[client]}});
      end
    end
  end

  hfh_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(BANK_ROWS)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(bank_rdata)
  );

endmodule
