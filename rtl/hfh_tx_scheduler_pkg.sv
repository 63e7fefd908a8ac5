// Types and helpers shared by the units of the uplink transmit scheduler.
package hfh_tx_scheduler_pkg;
  import hfh_pkg::*;

  localparam int unsigned KEY_W = 9;  // deadlines and BF ticks
  localparam int unsigned MAX_N = 16;
  localparam int unsigned MAX_NLOG = 4;
  localparam int unsigned END_W = UL_RING_W + 1;  // head end bits, a signed age up to R
  localparam int unsigned RUN_W = 5;  // in-order BFs since a jump, held at MAX_N
  localparam int unsigned GEN_W = UL_RING_W + 1;  // numbering breaks per port
  localparam int unsigned BREAK_DEPTH = UL_RING_MAX;  // break positions kept per port
  localparam int unsigned BREAK_ADDR_W = UL_RING_W;
  localparam int unsigned OVERRUN_MARGIN = 2;
  localparam int unsigned OVERRUN_MARGIN_M1 = 4;

  // Position of a BF in the port's count, ring and numbering
  typedef struct packed {
    logic [UL_BFCNT_W-1:0] count;
    logic [UL_RING_W-1:0]  slot;
    logic [RFN_LOW_W-1:0]  rfn;
    logic [Z_W-1:0]        z;
    logic [X_W-1:0]        x;
  } bf_pos_t;

  typedef struct packed {
    bf_pos_t          pos;
    logic [RUN_W-1:0] run;
    logic [GEN_W-1:0] gen;   // breaks up to and including this BF
    logic [KEY_W-1:0] tick;
  } bf_event_t;

  // Flow head, the first BF of the next message to decide
  typedef struct packed {
    bf_pos_t          head;
    logic [SEQ_W-1:0] seq;
  } head_entry_t;

  localparam int unsigned EVENT_W = $bits(bf_event_t);
  localparam int unsigned HEAD_W = $bits(bf_pos_t);
  localparam int unsigned ENTRY_W = $bits(head_entry_t);

  // Position a given number of BFs later in the same numbering
  function automatic bf_pos_t pos_advance(input bf_pos_t pos, input logic [X_W-1:0] offset,
                                          input logic [UL_RING_W-1:0] ring_bfs);
    bf_pos_t                 next;
    logic    [  UL_RING_W:0] slot_sum;
    logic    [UL_RING_W-1:0] slot_wrap;
    logic                    wrap;
    logic    [        X_W:0] x_sum;
    slot_sum = {1'b0, pos.slot} + (UL_RING_W + 1)'(offset);
    x_sum = {1'b0, pos.x} + (X_W + 1)'(offset);
    next.count = pos.count + UL_BFCNT_W'(offset);
    slot_wrap = UL_RING_W'(slot_sum - (UL_RING_W + 1)'(ring_bfs));
    wrap = slot_sum >= (UL_RING_W + 1)'(ring_bfs);
    next.slot = wrap ? slot_wrap : UL_RING_W'(slot_sum);
    next.x = x_sum[X_W-1:0];
    next.z = pos.z;
    next.rfn = pos.rfn;
    if (x_sum[X_W]) begin
      next.z = (pos.z == Z_W'(Z_COUNT - 1)) ? '0 : pos.z + Z_W'('d1);
      if (pos.z == Z_W'(Z_COUNT - 1)) begin
        next.rfn = pos.rfn + RFN_LOW_W'('d1);
      end
    end
    return next;
  endfunction

  // Largest distance from a protected BF to a BF that the framer may still write, as the framer
  // has it. Its padded last row reaches three slots ahead at m = 1.
  function automatic logic [UL_RING_W-1:0] overwrite_limit(input logic [OPTION_W-1:0] option,
                                                           input logic [UL_RING_W-1:0] ring_bfs);
    logic mult_one;
    mult_one = (option_mult(option) == MULT_W'('d1));
    return ring_bfs - (mult_one ? UL_RING_W'(OVERRUN_MARGIN_M1) : UL_RING_W'(OVERRUN_MARGIN));
  endfunction

endpackage
