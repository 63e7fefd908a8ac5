// Sixteen row banks of the page buffer with one in-order request queue per client.
module hfh_pool_array
  import hfh_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 9,
    parameter int unsigned ARRAY_BANKS = NUM_BANKS,
    parameter int unsigned RMW_CLIENT = 6,
    parameter logic [NUM_CLIENTS-1:0] READ_CLIENTS = '0,
    parameter logic [NUM_CLIENTS-1:0] DEEP_CLIENTS = '0,  // queues of four instead of two
    localparam int unsigned COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    // REQUESTS
    input logic [NUM_CLIENTS-1:0] push_valid,
    input logic [NUM_CLIENTS-1:0] push_skip,  // no bank access, answered in order
    input logic [NUM_CLIENTS-1:0] push_nopage,
    input logic [NUM_CLIENTS-1:0] push_write,
    input logic [NUM_CLIENTS-1:0][ROW_BYTES-1:0] push_byte_enable,
    input logic [NUM_CLIENTS-1:0][BANK_W-1:0] push_bank,
    input logic [NUM_CLIENTS-1:0][BANK_ROW_W-1:0] push_bank_row,
    input logic [NUM_CLIENTS-1:0][ROW_W-1:0] push_data,
    output logic [NUM_CLIENTS-1:0][COUNT_W-1:0] queue_count,

    // The read-modify-write client pushes its data before its address
    input logic rmw_data_push,

    // RESPONSES
    // Writes are answered three cycles after the grant and reads two, with the
    // bank's read data in that cycle only.
    output logic [NUM_CLIENTS-1:0]            rsp_valid,
    output logic [NUM_CLIENTS-1:0]            rsp_nopage,
    output logic [NUM_CLIENTS-1:0][ROW_W-1:0] rsp_data
);

  typedef struct packed {
    logic                  skip;
    logic                  nopage;
    logic                  write;
    logic [ROW_BYTES-1:0]  byte_enable;
    logic [BANK_W-1:0]     bank;
    logic [BANK_ROW_W-1:0] bank_row;
    logic [ROW_W-1:0]      data;
  } request_t;

  typedef struct packed {
    logic              skip;
    logic              nopage;
    logic [BANK_W-1:0] bank;
  } tag_t;

  request_t [NUM_CLIENTS-1:0]                  head;
  /* verilator lint_off UNUSEDSIGNAL */
  request_t [NUM_CLIENTS-1:0]                  popped;  // only data and byte enables are used
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [NUM_CLIENTS-1:0]                  head_valid;
  logic     [NUM_CLIENTS-1:0]                  pop;
  logic     [ARRAY_BANKS-1:0][NUM_CLIENTS-1:0] bank_request;
  logic     [ARRAY_BANKS-1:0][NUM_CLIENTS-1:0] bank_grant;
  logic     [NUM_CLIENTS-1:0][ BANK_ROW_W-1:0] head_bank_row;
  logic     [NUM_CLIENTS-1:0]                  head_write;
  logic     [NUM_CLIENTS-1:0][      ROW_W-1:0] popped_data;
  logic     [ARRAY_BANKS-1:0][      ROW_W-1:0] bank_rdata;
  logic                                        rmw_granted;
  logic                                        rmw_combine;
  logic                                        rmw_partial;
  logic                                        rmw_writeback;
  logic     [     BANK_W-1:0]                  rmw_writeback_bank;
  logic     [ BANK_ROW_W-1:0]                  rmw_writeback_bank_row;
  logic     [      ROW_W-1:0]                  rmw_writeback_data;
  tag_t     [NUM_CLIENTS-1:0]                  tag_grant;
  tag_t     [NUM_CLIENTS-1:0]                  tag_read;
  logic     [NUM_CLIENTS-1:0]                  tag_grant_valid;
  logic     [NUM_CLIENTS-1:0]                  tag_read_valid;

  // CLIENT QUEUES
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_queue
    localparam int unsigned DEPTH = DEEP_CLIENTS[client] ? 4 : 2;
    request_t pushed;

    always_comb begin
      pushed.skip        = push_skip[client];
      pushed.nopage      = push_nopage[client];
      pushed.write       = push_write[client];
      pushed.byte_enable = push_write[client] ? push_byte_enable[client] : '0;
      pushed.bank        = push_bank[client];
      pushed.bank_row    = push_bank_row[client];
      pushed.data        = push_write[client] ? push_data[client] : '0;
    end

    if (client == RMW_CLIENT) begin : g_split
      // Address and data queues pop together. The address of an entry is
      // pushed after its data, so the data head always matches the address head.
      typedef struct packed {
        logic                  skip;
        logic                  nopage;
        logic                  write;
        logic [BANK_W-1:0]     bank;
        logic [BANK_ROW_W-1:0] bank_row;
      } address_t;

      typedef struct packed {
        logic [ROW_BYTES-1:0] byte_enable;
        logic [ROW_W-1:0]     data;
      } payload_t;

      address_t address_pushed;
      address_t address_head;
      payload_t payload_pushed;
      payload_t payload_head;
      payload_t payload_popped;
      /* verilator lint_off UNUSEDSIGNAL */
      logic payload_valid;  // follows the address head
      /* verilator lint_on UNUSEDSIGNAL */
      /* verilator lint_off UNUSEDSIGNAL */
      address_t address_popped;
      logic [COUNT_W-1:0] address_count;
      /* verilator lint_on UNUSEDSIGNAL */

      always_comb begin
        address_pushed.skip        = pushed.skip;
        address_pushed.nopage      = pushed.nopage;
        address_pushed.write       = pushed.write;
        address_pushed.bank        = pushed.bank;
        address_pushed.bank_row    = pushed.bank_row;
        payload_pushed.byte_enable = pushed.byte_enable;
        payload_pushed.data        = pushed.data;
      end

      hfh_pool_queue #(
          .WIDTH  ($bits(address_t)),
          .DEPTH  (DEPTH),
          .COUNT_W(COUNT_W)
      ) u_queue (
          .clk        (clk),
          .rst_n      (rst_n),
          .push       (push_valid[client]),
          .push_data  (address_pushed),
          .pop        (pop[client]),
          .head_valid (head_valid[client]),
          .head_data  (address_head),
          .popped_data(address_popped),
          .count      (address_count)
      );

      hfh_pool_queue #(
          .WIDTH  ($bits(payload_t)),
          .DEPTH  (DEPTH),
          .COUNT_W(COUNT_W)
      ) u_data_queue (
          .clk        (clk),
          .rst_n      (rst_n),
          .push       (rmw_data_push),
          .push_data  (payload_pushed),
          .pop        (pop[client]),
          .head_valid (payload_valid),
          .head_data  (payload_head),
          .popped_data(payload_popped),
          .count      (queue_count[client])
      );

      always_comb begin
        head[client].skip          = address_head.skip;
        head[client].nopage        = address_head.nopage;
        head[client].write         = address_head.write;
        head[client].byte_enable   = payload_head.byte_enable;
        head[client].bank          = address_head.bank;
        head[client].bank_row      = address_head.bank_row;
        head[client].data          = payload_head.data;
        popped[client]             = head[client];
        popped[client].byte_enable = payload_popped.byte_enable;
        popped[client].data        = payload_popped.data;
      end
    end else begin : g_queued
      hfh_pool_queue #(
          .WIDTH  ($bits(request_t)),
          .DEPTH  (DEPTH),
          .COUNT_W(COUNT_W)
      ) u_queue (
          .clk        (clk),
          .rst_n      (rst_n),
          .push       (push_valid[client]),
          .push_data  (pushed),
          .pop        (pop[client]),
          .head_valid (head_valid[client]),
          .head_data  (head[client]),
          .popped_data(popped[client]),
          .count      (queue_count[client])
      );
    end

    assign head_bank_row[client] = head[client].bank_row;
    assign head_write[client]    = head[client].write;
    assign popped_data[client]   = popped[client].data;
  end

  // BANK REQUESTS
  always_comb begin
    for (int unsigned bank = 0; bank < ARRAY_BANKS; bank++) begin
      for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
        bank_request[bank][client] = head_valid[client] && !head[client].skip &&
            (head[client].bank == BANK_W'(bank));
      end
    end
  end

  // Skipped requests leave the queue at once and keep their place in the response order.
  always_comb begin
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      pop[client] = head_valid[client] && head[client].skip;
      for (int unsigned bank = 0; bank < ARRAY_BANKS; bank++) begin
        pop[client] = pop[client] || bank_grant[bank][client];
      end
    end
  end

  // SHARED READ-MODIFY-WRITE
  always_comb begin
    rmw_granted = 1'b0;
    for (int unsigned bank = 0; bank < ARRAY_BANKS; bank++) begin
      rmw_granted = rmw_granted || bank_grant[bank][RMW_CLIENT];
    end
  end

  hfh_pool_rmw #(
      .ARRAY_BANKS(ARRAY_BANKS)
  ) u_rmw (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_write        (head[RMW_CLIENT].write),
      .head_bank         (head[RMW_CLIENT].bank),
      .head_bank_row     (head[RMW_CLIENT].bank_row),
      .head_byte_enable  (head[RMW_CLIENT].byte_enable),
      .head_data         (head[RMW_CLIENT].data),
      .head_granted      (rmw_granted),
      .popped_byte_enable(popped[RMW_CLIENT].byte_enable),
      .popped_data       (popped[RMW_CLIENT].data),
      .combine           (rmw_combine),
      .partial           (rmw_partial),
      .writeback         (rmw_writeback),
      .writeback_bank    (rmw_writeback_bank),
      .writeback_bank_row(rmw_writeback_bank_row),
      .writeback_data    (rmw_writeback_data),
      .bank_rdata        (bank_rdata)
  );

  // BANKS
  for (genvar bank = 0; bank < ARRAY_BANKS; bank++) begin : g_bank
    localparam logic [BANK_W-1:0] BANK_INDEX = BANK_W'(bank);
    logic writeback_here;

    assign writeback_here = rmw_writeback && (rmw_writeback_bank == BANK_INDEX);

    hfh_pool_bank #(
        .NUM_CLIENTS  (NUM_CLIENTS),
        .RMW_CLIENT   (RMW_CLIENT),
        .WRITE_CLIENTS(~READ_CLIENTS)
    ) u_bank (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .client_request        (bank_request[bank]),
        .client_write          (head_write),
        .client_bank_row       (head_bank_row),
        .client_popped_data    (popped_data),
        .client_grant          (bank_grant[bank]),
        .rmw_combine           (rmw_combine),
        .rmw_partial           (rmw_partial),
        .rmw_writeback         (writeback_here),
        .rmw_writeback_bank_row(rmw_writeback_bank_row),
        .rmw_writeback_data    (rmw_writeback_data),
        .bank_rdata            (bank_rdata[bank])
    );
  end

  // RESPONSE PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_grant_valid <= '0;
      tag_read_valid  <= '0;
    end else begin
      tag_grant_valid <= pop;
      tag_read_valid  <= tag_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      if (pop[client]) begin
        tag_grant[client].skip   <= head[client].skip;
        tag_grant[client].nopage <= head[client].nopage;
        tag_grant[client].bank   <= head[client].bank;
      end
      if (tag_grant_valid[client]) begin
        tag_read[client].skip   <= tag_grant[client].skip;
        tag_read[client].nopage <= tag_grant[client].nopage;
        tag_read[client].bank   <= tag_grant[client].bank;
      end
    end
  end

  // Read data goes to the client straight from the bank, because every reader
  // writes it into a register file of its own in that cycle. Writes keep a
  // response register for their no-page flag.
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_rsp
    if (READ_CLIENTS[client]) begin : g_read
      assign rsp_valid[client]  = tag_read_valid[client];
      assign rsp_nopage[client] = tag_read[client].nopage;
      assign rsp_data[client]   = tag_read[client].skip ? '0 : bank_rdata[tag_read[client].bank];
    end else begin : g_write
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rsp_valid[client] <= 1'b0;
        end else begin
          rsp_valid[client] <= tag_read_valid[client];
        end
      end

      always_ff @(posedge clk) begin
        if (tag_read_valid[client]) begin
          rsp_nopage[client] <= tag_read[client].nopage;
        end
      end

      assign rsp_data[client] = '0;
    end
  end

endmodule
