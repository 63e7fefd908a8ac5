// Read-modify-write of partial rows, shared by the sixteen banks.
module hfh_pool_rmw
  import hfh_pkg::*;
#(
    parameter int unsigned ARRAY_BANKS = NUM_BANKS
) (
    input logic clk,
    input logic rst_n,

    // HEAD OF THE WRITING CLIENT
    input logic                  head_write,
    input logic [    BANK_W-1:0] head_bank,
    input logic [BANK_ROW_W-1:0] head_bank_row,
    input logic [ ROW_BYTES-1:0] head_byte_enable,
    input logic [     ROW_W-1:0] head_data,
    input logic                  head_granted,
    input logic [ ROW_BYTES-1:0] popped_byte_enable,  // head granted in the previous cycle
    input logic [     ROW_W-1:0] popped_data,

    // BANK CONTROL
    output logic combine,  // head folds into a row in flight
    output logic partial,  // head needs a read-modify-write
    output logic writeback,  // write-back claims its bank this cycle
    output logic [BANK_W-1:0] writeback_bank,
    output logic [BANK_ROW_W-1:0] writeback_bank_row,
    output logic [ROW_W-1:0] writeback_data,  // one cycle after writeback
    input logic [ARRAY_BANKS-1:0][ROW_W-1:0] bank_rdata
);

  typedef struct packed {
    logic [BANK_W-1:0]     bank;
    logic [BANK_ROW_W-1:0] bank_row;
  } row_t;

  typedef struct packed {
    logic [BANK_W-1:0]     bank;
    logic [BANK_ROW_W-1:0] bank_row;
    logic [ROW_BYTES-1:0]  byte_enable;
    logic [ROW_W-1:0]      data;
  } rmw_t;

  row_t             rmw_read;  // read issued, data not back yet
  rmw_t             rmw_merge;  // data back, write-back this cycle
  rmw_t             rmw_next;
  logic             rmw_read_valid;
  logic             rmw_merge_valid;
  logic             combine_read;
  logic             combine_merge;
  logic             combining;
  logic             fresh;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] merged;

  // ROWS IN FLIGHT
  // A partial row is read, merged and written back two cycles after its grant.
  // The client grants at most one row per cycle, so one pipeline serves every
  // bank. Later writes to a row in flight are folded into its write-back, so
  // the row stays atomic and a run of partial rows costs one cycle each.
  assign combine_read = rmw_read_valid && head_write && (head_bank == rmw_read.bank) &&
      (head_bank_row == rmw_read.bank_row);
  assign combine_merge = rmw_merge_valid && head_write && (head_bank == rmw_merge.bank) &&
      (head_bank_row == rmw_merge.bank_row);
  assign combine = combine_read || combine_merge;
  assign partial = head_write && (head_byte_enable != '1);
  assign combining = head_granted && combine;
  assign fresh = head_granted && partial && !combine;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_read_valid  <= 1'b0;
      rmw_merge_valid <= 1'b0;
    end else begin
      rmw_read_valid  <= fresh;
      rmw_merge_valid <= rmw_read_valid;
    end
  end

  // The row in the read stage takes its bytes from the client's queue slot,
  // which stays in place for the cycle after its pop.
  always_comb begin
    rmw_next.bank        = rmw_read.bank;
    rmw_next.bank_row    = rmw_read.bank_row;
    rmw_next.byte_enable = popped_byte_enable;
    rmw_next.data        = popped_data;
    if (combining && combine_read) begin
      rmw_next.byte_enable = popped_byte_enable | head_byte_enable;
      for (int unsigned byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
        if (head_byte_enable[byte_index]) begin
          rmw_next.data[8*byte_index+:8] = head_data[8*byte_index+:8];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fresh) begin
      rmw_read.bank     <= head_bank;
      rmw_read.bank_row <= head_bank_row;
    end
    if (rmw_read_valid) begin
      rmw_merge <= rmw_next;
    end
  end

  // MERGE
  assign read_row = bank_rdata[rmw_merge.bank];

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
      merged[8*byte_index+:8] = rmw_merge.byte_enable[byte_index] ?
          rmw_merge.data[8*byte_index+:8] : read_row[8*byte_index+:8];
      if (combining && combine_merge && head_byte_enable[byte_index]) begin
        merged[8*byte_index+:8] = head_data[8*byte_index+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_merge_valid) begin
      writeback_data <= merged;
    end
  end

  assign writeback          = rmw_merge_valid;
  assign writeback_bank     = rmw_merge.bank;
  assign writeback_bank_row = rmw_merge.bank_row;

endmodule
