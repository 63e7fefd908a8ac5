// Playout merger depositing placed pieces in order and writing whole BF rows to the frame buffer.
module hfh_playout_merger
  import hfh_pkg::*;
  import hfh_playout_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LAYOUT
    input logic [NUM_PORTS-1:0][FB_ROW_IDX_W-1:0]                fb_rows,
    input logic [NUM_PORTS-1:0][    FB_SLOTS-1:0][FB_ADDR_W-1:0] fb_slot_base,

    // PLACED PIECES
    input  logic           [1:0] ln_mg_valid,
    input  hfh_pl_placed_t [1:0] ln_mg_placed,
    output logic           [1:0] mg_ln_pop,

    // FRAME BUFFER
    output logic [FB_BANKS-1:0]                pl_fb_wr_valid,
    output logic [FB_BANKS-1:0][FB_ADDR_W-1:0] pl_fb_wr_addr,
    output logic [FB_BANKS-1:0][    ROW_W-1:0] pl_fb_wr_data,

    // JOB DONE
    output logic                 mg_pl_done_valid,
    output logic [   PORT_W-1:0] mg_pl_done_port,
    output logic [FB_SLOT_W-1:0] mg_pl_done_slot
);

  localparam int unsigned WINDOW_ROWS = 3;
  localparam int unsigned J_W = FB_ROW_IDX_W + 1;

  typedef logic [WINDOW_ROWS*ROW_W-1:0] window_bits_t;
  typedef logic [WINDOW_ROWS-1:0][ROW_W-1:0] window_rows_t;

  // WINDOW
  // Rows row_q to row_q+2 of the BF being built. Pieces arrive in offset
  // order, so every row below the next piece's first row is complete.
  logic           [        J_W-1:0]            row_q;
  logic           [WINDOW_ROWS-1:0][ROW_W-1:0] window_q;
  logic                                        order_q;  // lane holding the next piece

  // The second piece always belongs to the first piece's job, and fields
  // that the decompressors read are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  hfh_pl_placed_t                              first;
  hfh_pl_placed_t                              second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        first_valid;
  logic                                        second_valid;
  logic           [        J_W-1:0]            rows;
  logic           [        J_W-1:0]            limit;
  logic           [        J_W-1:0]            writes;
  logic           [        J_W-1:0]            row_next;
  logic           [        J_W-1:0]            first_offset;
  logic           [        J_W-1:0]            second_offset;
  logic                                        first_take;
  logic                                        second_take;
  logic                                        job_done;

  assign first        = ln_mg_placed[order_q];
  assign second       = ln_mg_placed[!order_q];
  assign first_valid  = ln_mg_valid[order_q];
  assign second_valid = ln_mg_valid[!order_q];
  assign rows         = J_W'(fb_rows[first.port]);

  always_comb begin
    logic [J_W-1:0] available;
    limit = first.last ? rows : J_W'(first.row);
    available = (limit > row_q) ? (limit - row_q) : '0;
    writes = first_valid ? ((available > J_W'(2'd2)) ? J_W'(2'd2) : available) : '0;
    row_next = row_q + writes;
    first_offset = J_W'(first.row) - row_next;
    second_offset = J_W'(second.row) - row_next;
    // A job also ends if its port's option shrank the BF under it
    job_done = first_valid && first.last && (row_next >= rows);
    first_take    = first_valid &&
                    (first.last ? job_done
                                : (first_offset + J_W'(first.span) < J_W'(WINDOW_ROWS)));
    second_take   = first_take && !first.last && second_valid && !second.last &&
                    (second_offset + J_W'(second.span) < J_W'(WINDOW_ROWS));
  end

  assign mg_ln_pop[0] = order_q ? second_take : first_take;
  assign mg_ln_pop[1] = order_q ? first_take : second_take;

  // DEPOSIT
  logic [WINDOW_ROWS-1:0][ROW_W-1:0] window_next;

  function automatic logic [WINDOW_ROWS*ROW_W-1:0] place(input logic [2*ROW_W-1:0] data,
                                                         input logic [J_W-1:0] offset);
    logic [WINDOW_ROWS*ROW_W-1:0] result;
    result = '0;
    case (offset)
      J_W'(2'd0): result = {{ROW_W{1'b0}}, data};
      J_W'(2'd1): result = {data, {ROW_W{1'b0}}};
      J_W'(2'd2): result = {data[ROW_W-1:0], {2 * ROW_W{1'b0}}};
      default: result = '0;
    endcase
    place = result;
  endfunction

  always_comb begin
    logic [WINDOW_ROWS*ROW_W-1:0] shifted;
    case (writes)
      J_W'(2'd1): shifted = {{ROW_W{1'b0}}, window_q[2], window_q[1]};
      J_W'(2'd2): shifted = {{2 * ROW_W{1'b0}}, window_q[2]};
      default: shifted = window_bits_t'(window_q);
    endcase
    if (first_take) begin
      shifted = shifted | place(first.data, first_offset);
    end
    if (second_take) begin
      shifted = shifted | place(second.data, second_offset);
    end
    window_next = job_done ? window_rows_t'('0) : window_rows_t'(shifted);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q    <= '0;
      window_q <= '0;
      order_q  <= 1'b0;
    end else begin
      row_q    <= job_done ? '0 : row_next;
      window_q <= window_next;
      if (first_take && !second_take) begin
        order_q <= !order_q;
      end
    end
  end

  // FRAME BUFFER WRITES
  // Complete rows go to the RAM straight from the window, which the RAM
  // samples at the clock edge anyway. Done follows the last write by a
  // cycle, so the mappers see the slot ready only after the row is in the RAM.
  logic [FB_ADDR_W-1:0] row_addr;

  assign row_addr          = fb_slot_base[first.port][first.slot] + FB_ADDR_W'(row_q);
  assign pl_fb_wr_valid[0] = (writes != '0);
  assign pl_fb_wr_valid[1] = (writes == J_W'(2'd2));
  assign pl_fb_wr_addr[0]  = row_addr;
  assign pl_fb_wr_addr[1]  = row_addr + 1'b1;
  assign pl_fb_wr_data[0]  = window_q[0];
  assign pl_fb_wr_data[1]  = window_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_pl_done_valid <= 1'b0;
      mg_pl_done_port  <= '0;
      mg_pl_done_slot  <= '0;
    end else begin
      mg_pl_done_valid <= job_done;
      mg_pl_done_port  <= first.port;
      mg_pl_done_slot  <= first.slot;
    end
  end

endmodule
