// Uplink demapper lane, reads the pool rows under a piece and shifts the piece to bit 0.
module hfh_ul_demapper_lane
  import hfh_pkg::*;
#(
    parameter  int unsigned RSP_DEPTH   = 8,   // pool rows reserved per lane
    parameter  int unsigned CMD_DEPTH   = 2,
    localparam int unsigned RING_BIT_W  = 19,
    localparam int unsigned PIECE_LEN_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // PIECE COMMANDS
    input  logic                   cut_lane_cmd_valid,
    output logic                   lane_cut_cmd_ready,
    input  logic [ RING_BIT_W-1:0] cut_lane_cmd_addr,   // bit address in the ring
    input  logic [PIECE_LEN_W-1:0] cut_lane_cmd_len,    // 1 to 256
    input  logic [     PAGE_W-1:0] cut_lane_cmd_page,   // first page of the ring
    input  logic                   cut_lane_cmd_pair,   // pair start, or second piece that turns
    input  logic                   cut_lane_cmd_last,   // last piece of the message

    // POOL READS
    output logic                       dm_pb_rd_valid,
    input  logic                       pb_dm_rd_ready,
    output hfh_pool_addr_t             dm_pb_rd_addr,
    input  logic                       pb_dm_rd_rsp_valid,
    input  logic           [ROW_W-1:0] pb_dm_rd_rsp_data,

    // PIECES
    output logic                   lane_app_piece_valid,
    input  logic                   app_lane_piece_ready,
    output logic [      ROW_W-1:0] lane_app_piece_data,
    output logic [PIECE_LEN_W-1:0] lane_app_piece_len,
    output logic                   lane_app_piece_pair,
    output logic                   lane_app_piece_last,
    output logic                   lane_cut_piece_done    // every row of a piece has returned
);

  localparam int unsigned RSP_PTR_W = unsigned'($clog2(RSP_DEPTH));
  localparam int unsigned RSP_CNT_W = RSP_PTR_W + 1;
  localparam int unsigned CMD_PTR_W = (CMD_DEPTH > 1) ? unsigned'($clog2(CMD_DEPTH)) : 1;
  localparam int unsigned CMD_CNT_W = unsigned'($clog2(CMD_DEPTH + 1));
  localparam int unsigned RING_ROW_W = RING_BIT_W - 8;
  localparam int unsigned OUT_DEPTH = 2;

  typedef struct packed {
    logic [RING_BIT_W-1:0]  addr;
    logic [PIECE_LEN_W-1:0] len;
    logic [PAGE_W-1:0]      page;
    logic                   pair;
    logic                   last;
  } lane_cmd_t;

  typedef struct packed {
    logic [7:0]             shift;
    logic [PIECE_LEN_W-1:0] len;
    logic                   two_rows;
    logic                   pair;
    logic                   last;
  } lane_wait_t;

  typedef struct packed {
    logic [ROW_W-1:0]       data;
    logic [PIECE_LEN_W-1:0] len;
    logic                   pair;
    logic                   last;
  } lane_piece_t;

  // COMMAND FIFO
  lane_cmd_t                 cmd_mem    [CMD_DEPTH];
  logic      [CMD_PTR_W-1:0] cmd_wr_ptr;
  logic      [CMD_PTR_W-1:0] cmd_rd_ptr;
  logic      [CMD_CNT_W-1:0] cmd_count;
  logic                      cmd_push;
  logic                      cmd_pop;
  lane_cmd_t                 cmd_head;

  assign lane_cut_cmd_ready = !clear && (cmd_count < CMD_CNT_W'(CMD_DEPTH));
  assign cmd_push = cut_lane_cmd_valid && lane_cut_cmd_ready;
  assign cmd_head = cmd_mem[cmd_rd_ptr];

  always_ff @(posedge clk) begin
    if (cmd_push) begin
      cmd_mem[cmd_wr_ptr] <= '{
          addr: cut_lane_cmd_addr,
          len: cut_lane_cmd_len,
          page: cut_lane_cmd_page,
          pair: cut_lane_cmd_pair,
          last: cut_lane_cmd_last
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wr_ptr <= '0;
      cmd_rd_ptr <= '0;
      cmd_count  <= '0;
    end else if (clear) begin
      cmd_wr_ptr <= '0;
      cmd_rd_ptr <= '0;
      cmd_count  <= '0;
    end else begin
      if (cmd_push) begin
        cmd_wr_ptr <= (cmd_wr_ptr == CMD_PTR_W'(CMD_DEPTH - 1)) ? '0 : cmd_wr_ptr + 1'b1;
      end
      if (cmd_pop) begin
        cmd_rd_ptr <= (cmd_rd_ptr == CMD_PTR_W'(CMD_DEPTH - 1)) ? '0 : cmd_rd_ptr + 1'b1;
      end
      cmd_count <= cmd_count + CMD_CNT_W'(cmd_push) - CMD_CNT_W'(cmd_pop);
    end
  end

  // ROW ADDRESSES
  logic           [RING_ROW_W-1:0] head_row;
  logic           [RING_ROW_W-1:0] head_next_row;
  logic                            head_two_rows;
  hfh_pool_addr_t                  head_first_addr;
  hfh_pool_addr_t                  head_second_addr;

  assign head_row = cmd_head.addr[RING_BIT_W-1:8];
  assign head_next_row = head_row + 1'b1;
  assign head_two_rows = ({1'b0, cmd_head.addr[7:0]} + cmd_head.len) > 9'd256;
  assign head_first_addr.page = cmd_head.page + PAGE_W'(head_row[RING_ROW_W-1:ROW_IN_PAGE_W]);
  assign head_first_addr.row = head_row[ROW_IN_PAGE_W-1:0];
  assign head_second_addr.page = cmd_head.page + PAGE_W'(head_next_row[RING_ROW_W-1:ROW_IN_PAGE_W]);
  assign head_second_addr.row = head_next_row[ROW_IN_PAGE_W-1:0];

  // READ ISSUE
  // Responses have no ready, so a read is only issued while its row has a place in the response FIFO.
  logic [RSP_CNT_W-1:0] reserved_rows;
  logic                 second_pending;
  logic                 issue_load;
  logic                 issue_free;
  logic                 credit_ok;
  logic                 row_read;
  logic                 wait_push;

  assign credit_ok = reserved_rows < RSP_CNT_W'(RSP_DEPTH);
  assign issue_free = !dm_pb_rd_valid || pb_dm_rd_ready;
  assign issue_load = !clear && (cmd_count != '0) && credit_ok && issue_free;
  assign cmd_pop = issue_load && (!head_two_rows || second_pending);
  assign wait_push = cmd_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_pb_rd_valid <= 1'b0;
      dm_pb_rd_addr  <= '0;
      second_pending <= 1'b0;
    end else if (clear) begin
      dm_pb_rd_valid <= 1'b0;
      second_pending <= 1'b0;
    end else begin
      if (issue_load) begin
        dm_pb_rd_valid <= 1'b1;
        dm_pb_rd_addr  <= second_pending ? head_second_addr : head_first_addr;
        second_pending <= head_two_rows && !second_pending;
      end else if (pb_dm_rd_ready) begin
        dm_pb_rd_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_rows <= '0;
    end else if (clear) begin
      reserved_rows <= '0;
    end else begin
      reserved_rows <= reserved_rows + RSP_CNT_W'(issue_load) - RSP_CNT_W'(row_read);
    end
  end

  // STALE RESPONSES
  // Reads issued before a clear still return afterwards, so they are counted and dropped.
  logic [RSP_CNT_W:0] in_flight;
  logic [RSP_CNT_W:0] stale;
  logic               rd_fire;
  logic               rsp_accept;

  assign rd_fire = dm_pb_rd_valid && pb_dm_rd_ready;
  assign rsp_accept = pb_dm_rd_rsp_valid && (stale == '0) && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      stale     <= '0;
    end else begin
      in_flight <= in_flight + (RSP_CNT_W + 1)'(rd_fire) - (RSP_CNT_W + 1)'(pb_dm_rd_rsp_valid);
      if (clear) begin
        stale <= in_flight + (RSP_CNT_W + 1)'(rd_fire) - (RSP_CNT_W + 1)'(pb_dm_rd_rsp_valid);
      end else if (pb_dm_rd_rsp_valid && (stale != '0)) begin
        stale <= stale - 1'b1;
      end
    end
  end

  // WAIT FIFO
  lane_wait_t                 wait_mem    [RSP_DEPTH];
  logic       [RSP_PTR_W-1:0] wait_wr_ptr;
  logic       [RSP_PTR_W-1:0] wait_rd_ptr;
  logic       [RSP_CNT_W-1:0] wait_count;
  logic                       wait_pop;
  lane_wait_t                 wait_head;

  assign wait_head = wait_mem[wait_rd_ptr];

  always_ff @(posedge clk) begin
    if (wait_push) begin
      wait_mem[wait_wr_ptr] <= '{
          shift: cmd_head.addr[7:0],
          len: cmd_head.len,
          two_rows: head_two_rows,
          pair: cmd_head.pair,
          last: cmd_head.last
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_wr_ptr <= '0;
      wait_rd_ptr <= '0;
      wait_count  <= '0;
    end else if (clear) begin
      wait_wr_ptr <= '0;
      wait_rd_ptr <= '0;
      wait_count  <= '0;
    end else begin
      if (wait_push) begin
        wait_wr_ptr <= wait_wr_ptr + 1'b1;
      end
      if (wait_pop) begin
        wait_rd_ptr <= wait_rd_ptr + 1'b1;
      end
      wait_count <= wait_count + RSP_CNT_W'(wait_push) - RSP_CNT_W'(wait_pop);
    end
  end

  // RESPONSE FIFO
  // Rows are held in a macro and read out one per cycle. A credit is returned when a row is read,
  // because the slot cannot be written before the next pool response.
  logic [RSP_PTR_W-1:0] rsp_wr_ptr;
  logic [RSP_PTR_W-1:0] rsp_rd_ptr;
  logic [RSP_CNT_W-1:0] rsp_count;
  logic [    ROW_W-1:0] row_data;

  hfh_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(RSP_DEPTH),
      .MACRO(1'b1)
  ) u_rsp_ram (
      .clk    (clk),
      .rd_req (row_read),
      .rd_addr(rsp_rd_ptr),
      .rd_data(row_data),
      .wr_req (rsp_accept),
      .wr_addr(rsp_wr_ptr),
      .wr_data(pb_dm_rd_rsp_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_wr_ptr <= '0;
      rsp_rd_ptr <= '0;
      rsp_count  <= '0;
    end else if (clear) begin
      rsp_wr_ptr <= '0;
      rsp_rd_ptr <= '0;
      rsp_count  <= '0;
    end else begin
      if (rsp_accept) begin
        rsp_wr_ptr <= rsp_wr_ptr + 1'b1;
      end
      if (row_read) begin
        rsp_rd_ptr <= rsp_rd_ptr + 1'b1;
      end
      rsp_count <= rsp_count + RSP_CNT_W'(rsp_accept) - RSP_CNT_W'(row_read);
    end
  end

  // ROW READ
  // The first row of a two-row piece is read ahead into low_row. The last row of a piece is read
  // only when the output FIFO has room for the piece in the next cycle.
  logic       [      1:0] out_count;
  logic                   out_pop;
  logic                   first_read;  // first row of the head piece is out of the macro
  logic                   read_first;
  logic                   read_last;
  logic       [      2:0] out_claimed;
  logic                   out_room;
  logic                   assemble_valid;
  logic                   capture_low;
  lane_wait_t             assemble;
  logic       [ROW_W-1:0] low_row;

  assign out_claimed = 3'(out_count) + 3'(assemble_valid) - 3'(out_pop);
  assign out_room = out_claimed < 3'(OUT_DEPTH);
  assign read_first = !clear && (wait_count != '0) && (rsp_count != '0) && wait_head.two_rows
                      && !first_read;
  assign read_last = !clear && (wait_count != '0) && (rsp_count != '0) && out_room
                     && (!wait_head.two_rows || first_read);
  assign row_read = read_first || read_last;
  assign wait_pop = read_last;
  assign lane_cut_piece_done = wait_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_read     <= 1'b0;
      assemble_valid <= 1'b0;
      capture_low    <= 1'b0;
    end else if (clear) begin
      first_read     <= 1'b0;
      assemble_valid <= 1'b0;
      capture_low    <= 1'b0;
    end else begin
      if (read_first) begin
        first_read <= 1'b1;
      end else if (read_last) begin
        first_read <= 1'b0;
      end
      assemble_valid <= read_last;
      capture_low    <= read_first;
    end
  end

  always_ff @(posedge clk) begin
    if (read_last) begin
      assemble <= wait_head;
    end
    if (capture_low) begin
      low_row <= row_data;
    end
  end

  // PIECE ASSEMBLY
  logic        [2*ROW_W-1:0] window;
  logic        [  ROW_W-1:0] window_shifted;
  logic        [  ROW_W-1:0] piece_mask;
  lane_piece_t               assembled;

  // A one-row piece never reaches the upper half, so the same row fills both halves.
  assign window = {row_data, assemble.two_rows ? low_row : row_data};
  assign window_shifted = ROW_W'(window >> assemble.shift);
  // A compare per bit avoids the 256-bit borrow chain of (1 << len) - 1
  always_comb begin
    for (int unsigned position = 0; position < ROW_W; position++) begin
      piece_mask[position] = PIECE_LEN_W'(position) < assemble.len;
    end
  end
  assign assembled = '{
          data: window_shifted & piece_mask,
          len: assemble.len,
          pair: assemble.pair,
          last: assemble.last
      };

  // OUTPUT FIFO
  lane_piece_t out_mem    [OUT_DEPTH];
  logic        out_wr_ptr;
  logic        out_rd_ptr;
  lane_piece_t out_head;

  assign out_head = out_mem[out_rd_ptr];
  assign lane_app_piece_valid = (out_count != '0);
  assign lane_app_piece_data = out_head.data;
  assign lane_app_piece_len = out_head.len;
  assign lane_app_piece_pair = out_head.pair;
  assign lane_app_piece_last = out_head.last;
  assign out_pop = lane_app_piece_valid && app_lane_piece_ready;

  always_ff @(posedge clk) begin
    if (assemble_valid) begin
      out_mem[out_wr_ptr] <= assembled;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr <= 1'b0;
      out_rd_ptr <= 1'b0;
      out_count  <= '0;
    end else if (clear) begin
      out_wr_ptr <= 1'b0;
      out_rd_ptr <= 1'b0;
      out_count  <= '0;
    end else begin
      if (assemble_valid) begin
        out_wr_ptr <= !out_wr_ptr;
      end
      if (out_pop) begin
        out_rd_ptr <= !out_rd_ptr;
      end
      out_count <= out_count + 2'(assemble_valid) - 2'(out_pop);
    end
  end

endmodule
