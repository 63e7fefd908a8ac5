// One bank of the page buffer with its fixed-priority arbiter and read-modify-write.
module hfh_pool_bank
  import hfh_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 9,
    parameter int unsigned RMW_CLIENT  = 6
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_CLIENTS-1:0]                 client_request,
    input  logic [NUM_CLIENTS-1:0]                 client_write,
    input  logic [NUM_CLIENTS-1:0][BANK_ROW_W-1:0] client_bank_row,
    input  logic [NUM_CLIENTS-1:0][ ROW_BYTES-1:0] client_byte_enable,
    input  logic [NUM_CLIENTS-1:0][     ROW_W-1:0] client_data,
    output logic [NUM_CLIENTS-1:0]                 client_grant,
    output logic [      ROW_W-1:0]                 bank_rdata
);

  localparam int unsigned WINNER_W = $clog2(NUM_CLIENTS);

  typedef struct packed {
    logic [BANK_ROW_W-1:0] bank_row;
    logic [ROW_BYTES-1:0]  byte_enable;
    logic [ROW_W-1:0]      data;
  } rmw_t;

  logic [NUM_CLIENTS-1:0] request_masked;
  logic                   granted;
  logic [   WINNER_W-1:0] winner;
  logic                   winner_partial;
  logic                   combine_read;
  logic                   combine_merge;
  logic                   combining;  // grant folded into a read-modify-write
  logic                   fresh_rmw;
  logic [      ROW_W-1:0] merged;
  rmw_t                   rmw_read;  // read issued, data not back yet
  rmw_t                   rmw_merge;  // data back, write-back this cycle
  rmw_t                   rmw_next;  // read in flight with any combined write
  logic                   rmw_read_valid;
  logic                   rmw_merge_valid;

  logic                   ram_req;
  logic                   ram_write;
  logic [ BANK_ROW_W-1:0] ram_addr;
  logic [      ROW_W-1:0] ram_wdata;

  // ARBITRATION
  // A partial row is read, merged and written back two cycles later, and the
  // write-back takes the bank for its cycle. Meanwhile further writes of the
  // read-modify-write client to a row in flight are folded into its write-back,
  // so that the row stays atomic and runs of partial rows cost one cycle each.
  // A partial row elsewhere in the bank may start its read while another is in
  // flight.
  assign combine_read = rmw_read_valid && client_write[RMW_CLIENT] &&
      (client_bank_row[RMW_CLIENT] == rmw_read.bank_row);
  assign combine_merge = rmw_merge_valid && client_write[RMW_CLIENT] &&
      (client_bank_row[RMW_CLIENT] == rmw_merge.bank_row);

  always_comb begin
    request_masked = client_request;
    if (rmw_merge_valid) begin
      request_masked = '0;
      request_masked[RMW_CLIENT] = client_request[RMW_CLIENT] && (combine_read || combine_merge);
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

  assign winner_partial = client_write[winner] && (client_byte_enable[winner] != '1);
  assign combining = granted && (winner == WINNER_W'(RMW_CLIENT)) &&
      (combine_read || combine_merge);
  assign fresh_rmw = granted && winner_partial && !combining;

  // MERGE
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
      merged[8*byte_index+:8] = rmw_merge.byte_enable[byte_index] ?
          rmw_merge.data[8*byte_index+:8] : bank_rdata[8*byte_index+:8];
      if (combining && combine_merge && client_byte_enable[RMW_CLIENT][byte_index]) begin
        merged[8*byte_index+:8] = client_data[RMW_CLIENT][8*byte_index+:8];
      end
    end
  end

  always_comb begin
    rmw_next = rmw_read;
    if (combining && combine_read) begin
      rmw_next.byte_enable = rmw_read.byte_enable | client_byte_enable[RMW_CLIENT];
      for (int unsigned byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
        if (client_byte_enable[RMW_CLIENT][byte_index]) begin
          rmw_next.data[8*byte_index+:8] = client_data[RMW_CLIENT][8*byte_index+:8];
        end
      end
    end
  end

  // READ-MODIFY-WRITE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_read_valid  <= 1'b0;
      rmw_merge_valid <= 1'b0;
    end else begin
      rmw_read_valid  <= fresh_rmw;
      rmw_merge_valid <= rmw_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fresh_rmw) begin
      rmw_read.bank_row    <= client_bank_row[winner];
      rmw_read.byte_enable <= client_byte_enable[winner];
      rmw_read.data        <= client_data[winner];
    end
    if (rmw_read_valid) begin
      rmw_merge <= rmw_next;
    end
  end


  // RAM INPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_req <= 1'b0;
    end else begin
      ram_req <= (granted && !combining) || rmw_merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_merge_valid) begin
      ram_write <= 1'b1;
      ram_addr  <= rmw_merge.bank_row;
      ram_wdata <= merged;
    end else if (granted && !combining) begin
      ram_write <= client_write[winner] && !winner_partial;
      ram_addr  <= client_bank_row[winner];
      ram_wdata <= client_data[winner];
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
