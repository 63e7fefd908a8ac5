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
  localparam int unsigned BFP_PIECE_SAMPLES = 14;  // samples ending in one piece, at most
  localparam int unsigned BFP_CARRY_W = 31;  // unfinished sample or exponent byte
  localparam int unsigned BFP_WINDOW_W = ROW_W + BFP_CARRY_W;
  localparam int unsigned BLOCK_BIT_W = 9;  // bit offset in a block of up to 392 bits
  localparam int unsigned CARRY_CNT_W = 5;
  /* verilator lint_on UNUSEDPARAM */

  // Format of a compressed container, all zero for an uncompressed one
  typedef struct packed {
    logic                   compressed;
    logic                   first;       // first piece of the container
    logic                   closing;     // last piece of the container
    logic [WIDTH_W-1:0]     mantissa;
    logic [WIDTH_W-1:0]     width;
    logic [BLOCK_BIT_W-1:0] offset;      // bit offset of the source start in its block
    logic [BLOCK_POS_W-1:0] skip;        // leading samples read only for their exponent
  } hfh_pl_bfp_t;

  // Position of a compressed piece in its block, found by the lane from the
  // piece alone. Indices count in the piece's bits with the 31 carried stream
  // bits below them.
  typedef struct packed {
    logic                   need_exponent;  // the unfinished item is an exponent byte
    logic [CARRY_CNT_W-1:0] carry_bits;
    logic [BLOCK_POS_W-1:0] block_pos;      // block index of the unfinished sample
    logic [BLOCK_POS_W-1:0] skip;           // samples still to skip
    logic [BLOCK_BIT_W-1:0] start;          // first played sample
    logic [BLOCK_BIT_W-1:0] first_index;    // exponent byte of the next block
    logic [BLOCK_BIT_W-1:0] second_index;   // and of the block after it
    logic [2:0]             complete;       // exponent bytes that end in the piece
  } hfh_pl_link_t;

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
    hfh_pl_link_t            link;
  } hfh_pl_placed_t;

  // HELPERS
  function automatic logic [FB_SLOT_W-1:0] slot_next(input logic [FB_SLOT_W-1:0] slot);
    slot_next = (slot == FB_SLOT_W'(FB_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Exponent byte and 12 samples of 2M bits
  function automatic logic [BLOCK_BIT_W-1:0] block_bits(input logic [WIDTH_W-1:0] mantissa);
    block_bits = BLOCK_BIT_W'(4'd8) + BLOCK_BIT_W'(mantissa) * BLOCK_BIT_W'(5'd24);
  endfunction

  // Block position of a compressed piece, or only the start of the piece's
  // bits for any other piece
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hfh_pl_link_t link_of(input logic compressed, input hfh_pl_bfp_t bfp,
                                           input logic [PIECE_LEN_W-1:0] len);
    hfh_pl_link_t                   link;
    logic         [BLOCK_BIT_W-1:0] twice;  // 2M
    logic         [BLOCK_BIT_W-1:0] bits;
    logic         [BLOCK_BIT_W-1:0] past;  // bits past the exponent byte
    logic         [  BLOCK_BIT_W:0] stop;  // end of the piece, not wrapped
    logic         [  BLOCK_BIT_W:0] second;

    twice = BLOCK_BIT_W'(bfp.mantissa) << 1;
    bits = block_bits(bfp.mantissa);
    past = bfp.offset - BLOCK_BIT_W'(4'd8);
    stop = (BLOCK_BIT_W + 1)'(bfp.offset) + (BLOCK_BIT_W + 1)'(len);

    // Unfinished item
    link = '0;
    link.need_exponent = (bfp.offset < BLOCK_BIT_W'(4'd8));
    link.carry_bits = CARRY_CNT_W'(bfp.offset);
    if (!link.need_exponent) begin
      link.carry_bits = CARRY_CNT_W'(past);
      for (int unsigned index = 1; index < BFP_BLOCK; index++) begin
        if (past >= twice * BLOCK_BIT_W'(index)) begin
          link.block_pos  = BLOCK_POS_W'(index);
          link.carry_bits = CARRY_CNT_W'(past - twice * BLOCK_BIT_W'(index));
        end
      end
    end

    // First played sample and the exponent bytes after it
    link.skip = (bfp.skip > link.block_pos) ? bfp.skip - link.block_pos : '0;
    link.start = BLOCK_BIT_W'(BFP_CARRY_W) - BLOCK_BIT_W'(link.carry_bits) +
        (link.need_exponent ? BLOCK_BIT_W'(4'd8) : '0) + twice * BLOCK_BIT_W'(link.skip);
    link.first_index = BLOCK_BIT_W'(BFP_CARRY_W) + bits - bfp.offset;
    second = (BLOCK_BIT_W + 1)'(link.first_index) + (BLOCK_BIT_W + 1)'(bits);
    link.second_index = second[BLOCK_BIT_W] ? '1 : second[BLOCK_BIT_W-1:0];
    link.complete[0] = link.need_exponent && (stop >= (BLOCK_BIT_W + 1)'(4'd8));
    link.complete[1] = (stop >= (BLOCK_BIT_W + 1)'(bits) + (BLOCK_BIT_W + 1)'(4'd8));
    link.complete[2] = (stop >= ((BLOCK_BIT_W + 1)'(bits) << 1) + (BLOCK_BIT_W + 1)'(4'd8));

    if (!compressed) begin
      link = '0;
      link.start = BLOCK_BIT_W'(BFP_CARRY_W);
    end
    link_of = link;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
