// Types shared by the playout, the downlink frame buffer and the transmit mappers.
package hfh_playout_pkg;
  import hfh_pkg::*;

  // FRAME BUFFER
  localparam int unsigned FB_SLOTS = 3;  // lead of 2 BFs plus the BF being sent
  localparam int unsigned FB_SLOT_W = 2;
  localparam int unsigned FB_BANKS = 2;
  localparam int unsigned FB_SLOT_ROWS = MAX_MULT / 2;  // rows of an option 10 BF
  localparam int unsigned FB_SLOT_SPAN = FB_SLOT_ROWS + 1;  // one spare row to pick the first bank
  localparam int unsigned FB_PORT_ROWS = FB_SLOTS * FB_SLOT_SPAN;
  localparam int unsigned FB_DEPTH = NUM_PORTS * FB_PORT_ROWS;
  localparam int unsigned FB_ADDR_W = 9;
  localparam int unsigned FB_BANK_DEPTH = FB_DEPTH / FB_BANKS;
  localparam int unsigned FB_ROW_IDX_W = 5;
  localparam int unsigned FB_PHASE_W = 2;

  // PIECES
  localparam int unsigned PL_LANES = 2;
  localparam int unsigned RING_BIT_W = 22;  // bit position in a flow ring
  localparam int unsigned CONT_BIT_W = 15;  // 2wk
  localparam int unsigned BF_BIT_W = 13;  // bit position in a BF, below 6,144
  localparam int unsigned PIECE_LEN_W = 9;  // 1 to 256
  localparam int unsigned ROW_BIT_W = 8;

  // COMPRESSED CONTAINERS
  // Some are read only in builds with the decompressors.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned BLOCK_POS_W = 4;  // sample index in a 12-sample block
  localparam int unsigned BFP_EXP_W = 4;
  localparam int unsigned BFP_PIECE_SAMPLES = 16;  // samples ending in one piece, at most
  localparam int unsigned BFP_CARRY_W = 31;  // unfinished sample or exponent byte
  localparam int unsigned BFP_WINDOW_W = ROW_W + BFP_CARRY_W;
  /* verilator lint_on UNUSEDPARAM */

  // Format of a compressed container, all zero for an uncompressed one
  typedef struct packed {
    logic                   compressed;
    logic                   first;       // first piece of the container
    logic                   closing;     // last piece of the container
    logic [WIDTH_W-1:0]     mantissa;
    logic [WIDTH_W-1:0]     width;
    logic [BLOCK_POS_W-1:0] block_pos;   // block index of the sample at the source start
    logic [BLOCK_POS_W-1:0] skip;        // leading samples read only for their exponent
    logic [BFP_EXP_W-1:0]   exponent;    // in effect at the source start when block_pos is not 0
  } hfh_pl_bfp_t;

  // Container of one table entry, or the end of a job when last is set. A
  // compressed container's ring_bit and bits describe its source bits.
  typedef struct packed {
    logic                    last;
    logic [PORT_W-1:0]       port;
    logic [FB_SLOT_W-1:0]    slot;
    logic [FLOW_W-1:0] flow;
    logic                    check;     // valid bit query issued for this entry
    logic [MSG_SLOT_W-1:0]   msg_slot;
    logic [RING_BIT_W-1:0]   ring_bit;
    logic [CONT_BIT_W-1:0]   bits;
    logic [BF_BIT_W-1:0]     dst_bit;
    logic [PIECE_LEN_W-1:0]  cap;       // longest piece
    logic                    started;   // pieces already cut from it
    hfh_pl_bfp_t             bfp;
  } hfh_pl_desc_t;

  // One pool row read, or the end of a job when last is set
  typedef struct packed {
    logic                   last;
    logic [PORT_W-1:0]      port;
    logic [FB_SLOT_W-1:0]   slot;
    hfh_ring_addr_t         addr;
    logic [ROW_BIT_W-1:0]   src_bit;
    logic [PIECE_LEN_W-1:0] len;
    logic [BF_BIT_W-1:0]    dst_bit;
    hfh_pl_bfp_t            bfp;
  } hfh_pl_piece_t;

  // Piece shifted to its place in two consecutive BF rows. Lanes that leave
  // placing to the decompressors deliver the piece's bits from bit 0 instead.
  typedef struct packed {
    logic                    last;
    logic [PORT_W-1:0]       port;
    logic [FB_SLOT_W-1:0]    slot;
    logic [FB_ROW_IDX_W-1:0] row;      // first BF row touched
    logic                    span;     // also touches the next row
    logic [2*ROW_W-1:0]      data;
    logic [FLOW_W-1:0] flow;
    logic [PIECE_LEN_W-1:0]  len;
    logic [BF_BIT_W-1:0]     dst_bit;
    hfh_pl_bfp_t             bfp;
  } hfh_pl_placed_t;

  // HELPERS
  function automatic logic [FB_SLOT_W-1:0] slot_next(input logic [FB_SLOT_W-1:0] slot);
    slot_next = (slot == FB_SLOT_W'(FB_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Position k BFs later, k up to 3
  function automatic hfh_bf_pos_t pos_add(input hfh_bf_pos_t pos, input logic [1:0] k);
    logic [X_W:0] x;
    hfh_bf_pos_t result;
    x = {1'b0, pos.x} + (X_W + 1)'(k);
    result = pos;
    result.x = x[X_W-1:0];
    if (x[X_W]) begin
      if (pos.z == Z_W'(Z_COUNT - 1)) begin
        result.z   = '0;
        result.rfn = pos.rfn + 1'b1;
      end else begin
        result.z = pos.z + 1'b1;
      end
    end
    pos_add = result;
  endfunction

endpackage
