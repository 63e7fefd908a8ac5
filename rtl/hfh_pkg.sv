// Shared widths, types and helper functions of the Hillstar-FH gateway.
package hfh_pkg;

  // SIZES
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned NUM_FLOWS = 64;
  localparam int unsigned FLOW_W = 6;

  // CPRI TIMING
  localparam int unsigned BF_CYCLES = 87;
  localparam int unsigned CYCLE_W = 7;
  localparam int unsigned X_W = 8;
  localparam int unsigned Z_W = 8;
  localparam int unsigned Z_COUNT = 150;
  localparam int unsigned RFN_W = 12;
  localparam int unsigned RFN_LOW_W = 8;
  localparam int unsigned RF_CYCLES = 3_340_800;
  localparam int unsigned RF_CYCLE_W = 22;
  localparam int unsigned BF_PER_RF = 38_400;  // 150 x 256
  localparam int unsigned BFPOS_W = 16;  // Z*256+X within a radio frame

  // CPRI LINE
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned OPTION_W = 4;
  localparam int unsigned MULT_W = 6;  // m up to 48
  localparam int unsigned MAX_MULT = 48;
  localparam int unsigned IQ_BIT_W = 13;  // up to 5,760 IQ bits per BF
  localparam int unsigned IQ_BYTE_W = 10;  // up to 720 IQ bytes per BF

  // CONTAINERS AND MESSAGES
  localparam int unsigned WIDTH_W = 5;  // w or mantissa width, 8 to 20
  localparam int unsigned SAMPLES_W = 9;  // k per BF
  localparam int unsigned NLOG_W = 3;  // N = 1 << n_log2, n_log2 0 to 4
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned MSG_BYTE_W = 14;  // message data bytes
  localparam int unsigned MSG_HDR_BYTES = 8;
  localparam int unsigned ECPRI_HDR_BYTES = 4;
  localparam int unsigned MAX_MSGS_PER_FRAME = 64;
  localparam int unsigned FRAME_LEN_W = 14;  // up to 9,000 data octets
  localparam int unsigned MIN_DATA_FIELD = 46;

  // ETHERNET STREAM
  localparam int unsigned AXIS_W = 256;
  localparam int unsigned AXIS_BYTES = 32;
  localparam int unsigned AXIS_KEEP_W = 32;

  // PAGE BUFFER
  localparam int unsigned ROW_W = 256;
  localparam int unsigned ROW_BYTES = 32;
  localparam int unsigned ROWS_PER_PAGE = 8;
  localparam int unsigned ROW_IN_PAGE_W = 3;
  localparam int unsigned PAGE_BYTES = 256;
  localparam int unsigned NUM_PAGES = 1024;
  localparam int unsigned PAGE_W = 10;
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned BANK_ROWS = 512;
  localparam int unsigned BANK_ROW_W = 9;
  localparam int unsigned MAP_ENTRIES = 2048;
  localparam int unsigned MAP_W = 11;
  localparam int unsigned PAGE_SLOT_W = 11;  // page slot within a flow ring
  localparam int unsigned RING_BFS = 256;
  localparam int unsigned MSG_SLOT_W = 8;  // X / N
  localparam int unsigned UL_RING_MAX = 64;  // R, BFs per uplink ring
  localparam int unsigned UL_RING_W = 6;
  localparam int unsigned UL_BFCNT_W = 16;  // running BF count per port
  localparam int unsigned UL_TICK_W = 16;  // uplink deadlines in local BF ticks
  localparam int unsigned UL_STAMP_W = 2;  // low tick bits kept from a BF's last beat

  // TABLES
  localparam int unsigned TABLE_ENTRIES = 64;
  localparam int unsigned TABLE_IDX_W = 6;
  localparam int unsigned TABLE_CNT_W = 7;

  // REGISTERS
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned BUDGET_W = 8;
  localparam int unsigned TX_OFFSET_W = 22;

  // COUNTERS
  typedef enum logic [3:0] {
    CNT_UL_SENT      = 4'd0,
    CNT_UL_DROPPED   = 4'd1,
    CNT_UL_DEADLINE  = 4'd2,
    CNT_DL_ACCEPTED  = 4'd3,
    CNT_DL_LATE      = 4'd4,
    CNT_DL_EARLY     = 4'd5,
    CNT_DL_DUPLICATE = 4'd6,
    CNT_DL_SEQUENCE  = 4'd7,
    CNT_DL_FORMAT    = 4'd8,
    CNT_DL_LOST      = 4'd9
  } hfh_flow_cnt_e;
  localparam int unsigned NUM_FLOW_CNT = 10;

  typedef enum logic [6:0] {
    GCNT_RX_BAD_FRAME     = 7'd0,   // tuser set on tlast
    GCNT_RX_FILTERED      = 7'd1,   // destination, VLAN or EtherType mismatch
    GCNT_RX_OVERSIZE      = 7'd2,
    GCNT_RX_RUNT          = 7'd3,   // shorter than header plus one message
    GCNT_RX_CHAIN_OVERRUN = 7'd4,   // payload size past the frame end
    GCNT_RX_EXCESS_MSG    = 7'd5,   // messages past the 64th
    GCNT_RX_UNKNOWN       = 7'd6,   // type or flow not enabled
    GCNT_RX_REVISION      = 7'd7,
    GCNT_POOL_EXHAUSTED   = 7'd8,
    GCNT_CW_DROPPED       = 7'd9,
    GCNT_TIMING_RESYNC    = 7'd10,
    GCNT_RX_FIFO_OVERFLOW = 7'd11,
    GCNT_PORT0_SYNC_LOSS  = 7'd12,
    GCNT_PORT1_SYNC_LOSS  = 7'd13,
    GCNT_PORT2_SYNC_LOSS  = 7'd14,
    GCNT_PORT3_SYNC_LOSS  = 7'd15,
    GCNT_PORT0_SEQUENCE   = 7'd16,  // X or Z discontinuity
    GCNT_PORT1_SEQUENCE   = 7'd17,
    GCNT_PORT2_SEQUENCE   = 7'd18,
    GCNT_PORT3_SEQUENCE   = 7'd19,
    GCNT_PORT0_UL_OVERRUN = 7'd20,  // incoming BF discarded, ring slot still protected
    GCNT_PORT1_UL_OVERRUN = 7'd21,
    GCNT_PORT2_UL_OVERRUN = 7'd22,
    GCNT_PORT3_UL_OVERRUN = 7'd23,
    // control-word flow of port p, counter c at 32 + 16p + c
    GCNT_CW0_SENT         = 7'd32,
    GCNT_CW0_DROPPED      = 7'd33,
    GCNT_CW0_ACCEPTED     = 7'd34,
    GCNT_CW0_LATE         = 7'd35,
    GCNT_CW0_EARLY        = 7'd36,
    GCNT_CW0_DUPLICATE    = 7'd37,
    GCNT_CW0_SEQUENCE     = 7'd38,
    GCNT_CW0_FORMAT       = 7'd39,
    GCNT_CW0_LOST         = 7'd40,
    GCNT_CW1_SENT         = 7'd48,
    GCNT_CW1_DROPPED      = 7'd49,
    GCNT_CW1_ACCEPTED     = 7'd50,
    GCNT_CW1_LATE         = 7'd51,
    GCNT_CW1_EARLY        = 7'd52,
    GCNT_CW1_DUPLICATE    = 7'd53,
    GCNT_CW1_SEQUENCE     = 7'd54,
    GCNT_CW1_FORMAT       = 7'd55,
    GCNT_CW1_LOST         = 7'd56,
    GCNT_CW2_SENT         = 7'd64,
    GCNT_CW2_DROPPED      = 7'd65,
    GCNT_CW2_ACCEPTED     = 7'd66,
    GCNT_CW2_LATE         = 7'd67,
    GCNT_CW2_EARLY        = 7'd68,
    GCNT_CW2_DUPLICATE    = 7'd69,
    GCNT_CW2_SEQUENCE     = 7'd70,
    GCNT_CW2_FORMAT       = 7'd71,
    GCNT_CW2_LOST         = 7'd72,
    GCNT_CW3_SENT         = 7'd80,
    GCNT_CW3_DROPPED      = 7'd81,
    GCNT_CW3_ACCEPTED     = 7'd82,
    GCNT_CW3_LATE         = 7'd83,
    GCNT_CW3_EARLY        = 7'd84,
    GCNT_CW3_DUPLICATE    = 7'd85,
    GCNT_CW3_SEQUENCE     = 7'd86,
    GCNT_CW3_FORMAT       = 7'd87,
    GCNT_CW3_LOST         = 7'd88
  } hfh_global_cnt_e;
  localparam int unsigned NUM_GLOBAL_CNT = 24;  // counters 0 to 23
  localparam int unsigned GCNT_CW_BASE = 32;

  // Control-word flow counters, one set per port
  typedef enum logic [3:0] {
    CW_CNT_SENT      = 4'd0,
    CW_CNT_DROPPED   = 4'd1,
    CW_CNT_ACCEPTED  = 4'd2,
    CW_CNT_LATE      = 4'd3,
    CW_CNT_EARLY     = 4'd4,
    CW_CNT_DUPLICATE = 4'd5,
    CW_CNT_SEQUENCE  = 4'd6,
    CW_CNT_FORMAT    = 4'd7,
    CW_CNT_LOST      = 4'd8
  } hfh_cw_cnt_e;
  localparam int unsigned NUM_CW_CNT = 9;

  // The counter adds extra + 1. Only the page buffer's flush sends extra above
  // zero, and the counters drop the field for every other source.
  typedef struct packed {
    logic                  valid;
    hfh_flow_cnt_e         id;
    logic [FLOW_W-1:0]     flow;
    logic [MSG_SLOT_W-1:0] extra;
  } hfh_flow_evt_t;

  typedef struct packed {
    logic                 valid;
    hfh_global_cnt_e      id;
  } hfh_global_evt_t;

  // TIME
  typedef struct packed {
    logic [RFN_W-1:0]   rfn;
    logic [Z_W-1:0]     z;
    logic [X_W-1:0]     x;
    logic [CYCLE_W-1:0] cycle;  // 0 to 86 within the BF
  } hfh_time_t;

  // Per transmit port, valid in the BF's start cycle, and between starts,
  // where it gives the BF in progress (read at a renumbering and a switch-on)
  typedef struct packed {
    logic               bf_start;
    logic [RFN_W-1:0]   rfn;
    logic [Z_W-1:0]     z;
    logic [X_W-1:0]     x;
  } hfh_port_time_t;

  // CONFIGURATION
  typedef struct packed {
    logic [47:0]            dest_mac;  // uplink destination
    logic [47:0]            src_mac;   // uplink source
    logic [47:0]            local_mac; // downlink destination filter
    logic                   vlan_enable;
    logic [15:0]            vlan_tci;
    logic [15:0]            ethertype;
    logic [3:0]             revision;
    logic [7:0]             type_iq;
    logic [7:0]             type_cw;
    logic [FRAME_LEN_W-1:0] max_data_field;
    logic                   rx_vlan_check;  // compare VID of tagged frames
  } hfh_eth_cfg_t;

  typedef struct packed {
    logic                   enable;
    logic [OPTION_W-1:0]    option;  // 1 to 10, 11 is option 7A
    logic [PAGE_W-1:0]      ul_ring_base;  // first page of the uplink ring
    logic [UL_RING_W-1:0]   ul_ring_bfs;   // R
    logic [TX_OFFSET_W-1:0] tx_offset;
    logic [31:0]            subchannel2;   // byte Xs goes to X = 2 + 64*Xs
  } hfh_port_cfg_t;

  // CONTROL-WORD TUNNEL
  localparam int unsigned CW_WORD_W = 128;  // Tcw of 128 bits at most
  localparam int unsigned CW_WORD_BYTES = 16;
  localparam int unsigned CW_NS_COUNT = 64;
  localparam int unsigned CW_XS_COUNT = 4;
  localparam int unsigned CW_MSG_BFS = 64;  // one message per Xs quarter
  localparam int unsigned CW_NLOG2 = 6;
  localparam int unsigned CW_BYTE_CNT_W = 5;  // Tcw / 8, 1 to 16

  typedef struct packed {
    logic                   active;      // port enabled, option valid, some Ns and Xs selected
    logic [CW_NS_COUNT-1:0] ns_select;   // bit 0 is always zero
    logic [CW_XS_COUNT-1:0] xs_select;
    logic [SEQ_W-1:0]       seq_window;  // downlink sequence window W
  } hfh_cw_cfg_t;

  // Word 0 of a received BF, BF byte j in bits 8j+7:8j
  typedef struct packed {
    logic [Z_W-1:0]       z;
    logic [X_W-1:0]       x;
    logic [CW_WORD_W-1:0] word;
  } hfh_cw_word_t;

  // Header of a received control-word message, bytes 4 to 11 and the payload size
  typedef struct packed {
    logic [7:0]           flow;
    logic [SEQ_W-1:0]     seq;
    logic [RFN_LOW_W-1:0] rfn;
    logic [Z_W-1:0]       z;
    logic [X_W-1:0]       x;
    logic [7:0]           format;
    logic [7:0]           n_log2;
    logic [15:0]          payload_size;
  } hfh_cw_hdr_t;

  // Received control-word message, data bytes 32i to 32i+31 in beat i
  typedef struct packed {
    logic             first;
    logic             last;
    logic             dropped; // with last, the parser dropped the message
    hfh_cw_hdr_t      hdr;     // valid with first
    logic [ROW_W-1:0] data;
    logic [5:0]       nbytes;  // 0 to 32, 32 on every beat but the last
  } hfh_cw_rx_beat_t;

  // Word for one transmitted BF, bytes from Tcw / 8 on are zero
  typedef struct packed {
    logic                 valid;
    logic [Z_W-1:0]       z;
    logic [X_W-1:0]       x;
    logic [CW_WORD_W-1:0] word;
  } hfh_cw_tx_t;

  // FLOW CONFIGURATION READ PORTS
  // Fields that a unit needs for every flow in one cycle stay in flops and are
  // broadcast. The rest sit in register files, read by flow ID with the data one
  // cycle after the request. A flow's file entries are written only while its
  // broadcast enable is clear, and the enable rises at least two cycles after
  // the last such write, so a read requested while the enable is set returns
  // the flow's format.
  typedef struct packed {
    logic              enable;
    logic [PORT_W-1:0] port;
    logic [NLOG_W-1:0] n_log2;
  } hfh_ul_flow_ctl_t;

  typedef struct packed {
    logic [WIDTH_W-1:0]   width;
    logic [SAMPLES_W-1:0] samples;
    logic                 compressed;
    logic [WIDTH_W-1:0]   mantissa;
    logic [BUDGET_W-1:0]  budget;
  } hfh_ul_flow_fmt_t;

  // Uplink offset of a flow in one table copy
  typedef struct packed {
    logic                mapped;
    logic [IQ_BIT_W-1:0] offset;
  } hfh_ul_flow_offset_t;

  typedef struct packed {
    logic              enable;
    logic [PORT_W-1:0] port;
    logic [NLOG_W-1:0] n_log2;
  } hfh_dl_flow_ctl_t;

  typedef struct packed {
    logic [WIDTH_W-1:0]    width;
    logic [SAMPLES_W-1:0]  samples;
    logic                  compressed;
    logic [WIDTH_W-1:0]    mantissa;
    logic [MSG_BYTE_W-1:0] slot_bytes;
    logic [MAP_W-1:0]      map_base;
    logic [MAP_W-1:0]      map_size;
    logic [SEQ_W-1:0]      seq_window;
  } hfh_dl_flow_fmt_t;

  // Uplink format readers, both in the scheduler
  localparam int unsigned UL_FMT_WALK = 0;  // event walk, BUDGET
  localparam int unsigned UL_FMT_PICK = 1;  // format carried by the pick
  localparam int unsigned UL_FMT_READERS = 2;

  // Downlink format readers
  localparam int unsigned DL_FMT_SWEEP = 0;    // page buffer release sweep
  localparam int unsigned DL_FMT_FLUSH = 1;    // page buffer flow flush
  localparam int unsigned DL_FMT_CHECK = 2;    // parser message checks
  localparam int unsigned DL_FMT_COMMIT = 3;   // parser commit, SEQ_WINDOW
  localparam int unsigned DL_FMT_PLAYOUT = 4;  // playout walker
  localparam int unsigned DL_FMT_READERS = 5;

  // Resolved table entry, offsets are absolute bit offsets in the IQ data block
  typedef struct packed {
    logic [FLOW_W-1:0]   flow;
    logic [IQ_BIT_W-1:0] offset;
  } hfh_table_entry_t;

  // Per port view of one table copy
  typedef struct packed {
    logic [TABLE_IDX_W-1:0] first;
    logic [TABLE_CNT_W-1:0] count;
  } hfh_table_range_t;

  // Per port switch state, copy applies from radio frame flip_rfn on
  typedef struct packed {
    logic                 active;    // copy in use now
    logic                 pending;   // previous copy still used before flip_rfn
    logic [RFN_LOW_W-1:0] flip_rfn;
  } hfh_table_sel_t;

  // UPLINK
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic                  good;   // received without a sync or continuity fault
    logic [UL_RING_W-1:0]  ring_idx;
    logic [UL_BFCNT_W-1:0] bf_count;
    logic [RFN_LOW_W-1:0]  rfn;
    logic [Z_W-1:0]        z;
    logic [X_W-1:0]        x;
    logic [UL_STAMP_W-1:0] stamp;  // local BF of the last beat, modulo 4
  } hfh_ul_bf_done_t;

  typedef struct packed {
    logic [FLOW_W-1:0]     flow;
    logic                  cw;      // control-word flow
    logic [PORT_W-1:0]     port;
    logic [UL_RING_W-1:0]  ring_idx;  // first BF
    logic [UL_BFCNT_W-1:0] bf_count;
    logic [SEQ_W-1:0]      seq;
    logic [RFN_LOW_W-1:0]  rfn;
    logic [Z_W-1:0]        z;
    logic [X_W-1:0]        x;
    logic [MSG_BYTE_W-1:0] data_bytes;  // on the wire, compressed size when compressed
    // Flow format at pick, so later stages need not index the flow registers
    logic                  compressed;
    logic [WIDTH_W-1:0]    width;
    logic [WIDTH_W-1:0]    mantissa;
    logic [SAMPLES_W-1:0]  samples;
    logic [NLOG_W-1:0]     n_log2;
    // Offset in the table copy of the first BF, read at the pick
    logic [IQ_BIT_W-1:0]   offset;
    // Ring layout of the port at the pick, which a disabled port can change
    logic [OPTION_W-1:0]   option;
    logic [PAGE_W-1:0]     ring_base;
    logic [UL_RING_W-1:0]  ring_bfs;
    logic [UL_TICK_W-1:0]  deadline;  // judged when the MAC takes the message's first byte
  } hfh_ul_pick_t;

  // Message data stream, bytes 0 to nbytes-1 valid from bit 0
  typedef struct packed {
    logic [ROW_W-1:0]   data;
    logic [5:0]         nbytes;  // 1 to 32
    logic               last;
  } hfh_msg_beat_t;

  // PAGE BUFFER REQUESTS
  typedef struct packed {
    logic [PAGE_W-1:0]        page;
    logic [ROW_IN_PAGE_W-1:0] row;
  } hfh_pool_addr_t;

  typedef struct packed {
    hfh_pool_addr_t   addr;
    logic [ROW_W-1:0] data;
  } hfh_pool_wr_t;

  // Downlink ring access by flow and page slot, translated through the page map
  typedef struct packed {
    logic [FLOW_W-1:0]        flow;
    logic [PAGE_SLOT_W-1:0]   page_slot;
    logic [ROW_IN_PAGE_W-1:0] row;
  } hfh_ring_addr_t;

  typedef struct packed {
    hfh_ring_addr_t      addr;
    logic [ROW_BYTES-1:0] byte_enable;
    logic [ROW_W-1:0]     data;
  } hfh_ring_wr_t;

  typedef struct packed {
    logic [FLOW_W-1:0]     flow;
    logic [PORT_W-1:0]     port;
    logic [MSG_SLOT_W-1:0] slot;
    logic [RFN_LOW_W-1:0]  rfn;  // first BF of the message
    logic [Z_W-1:0]        z;
    logic [X_W-1:0]        x;
  } hfh_commit_t;

  typedef enum logic [1:0] {
    COMMIT_ACCEPTED  = 2'd0,
    COMMIT_LATE      = 2'd1,
    COMMIT_DUPLICATE = 2'd2,
    COMMIT_FLUSHED   = 2'd3
  } hfh_commit_result_e;

  // Downlink position of a port in its transmit numbering
  typedef struct packed {
    logic [RFN_LOW_W-1:0] rfn;
    logic [Z_W-1:0]       z;
    logic [X_W-1:0]       x;
  } hfh_bf_pos_t;

  // HELPERS
  function automatic logic [MULT_W-1:0] option_mult(input logic [OPTION_W-1:0] option);
    case (option)
      4'd1:    option_mult = 6'd1;
      4'd2:    option_mult = 6'd2;
      4'd3:    option_mult = 6'd4;
      4'd4:    option_mult = 6'd5;
      4'd5:    option_mult = 6'd8;
      4'd6:    option_mult = 6'd10;
      4'd7:    option_mult = 6'd16;
      4'd8:    option_mult = 6'd20;
      4'd9:    option_mult = 6'd24;
      4'd10:   option_mult = 6'd48;
      4'd11:   option_mult = 6'd16;
      default: option_mult = 6'd0;
    endcase
  endfunction

  // Control word bytes per BF, Tcw / 8
  function automatic logic [4:0] option_tcw_bytes(input logic [OPTION_W-1:0] option);
    case (option)
      4'd8, 4'd9, 4'd10, 4'd11: option_tcw_bytes = 5'd16;
      default:                  option_tcw_bytes = 5'(option_mult(option));
    endcase
  endfunction

  function automatic hfh_global_cnt_e gcnt_cw(input logic [PORT_W-1:0] port,
                                              input hfh_cw_cnt_e kind);
    gcnt_cw = hfh_global_cnt_e'(7'(GCNT_CW_BASE) + {1'b0, port, 4'd0} + 7'(kind));
  endfunction

  function automatic logic option_valid(input logic [OPTION_W-1:0] option);
    option_valid = (option >= 4'd1) && (option <= 4'd11);
  endfunction

  // 120 * m without a multiplier
  function automatic logic [IQ_BIT_W-1:0] option_iq_bits(input logic [OPTION_W-1:0] option);
    logic [IQ_BIT_W-1:0] m;
    m = IQ_BIT_W'(option_mult(option));
    option_iq_bits = (m << 7) - (m << 3);
  endfunction

  // Data bytes of a compressed message of nk samples with mantissa width m:
  // floor(nk/12) blocks of 1 + 3m bytes, and 1 + ceil(2rm/8) for r = nk mod 12.
  // The quotient by 12 is a multiply by 5,462 / 2^16, exact for nk below 8,192.
  localparam int unsigned BFP_BLOCK = 12;
  localparam int unsigned MSG_SAMPLES_W = 13;  // N * k, up to 16 x 511

  function automatic logic [MSG_BYTE_W-1:0] bfp_msg_bytes(input logic [MSG_SAMPLES_W-1:0] nk,
                                                          input logic [WIDTH_W-1:0] mantissa);
    logic [MSG_SAMPLES_W+12:0] product;
    logic [MSG_SAMPLES_W-1:0]  blocks;
    logic [3:0]                rest;
    logic [MSG_BYTE_W-1:0]     block_bytes;
    logic [MSG_BYTE_W-1:0]     rest_bits;
    product     = (MSG_SAMPLES_W + 13)'(nk) * 26'd5462;
    blocks      = MSG_SAMPLES_W'(product >> 16);
    rest        = 4'(nk - MSG_SAMPLES_W'(blocks * 13'd12));
    block_bytes = 14'd1 + 14'd3 * MSG_BYTE_W'(mantissa);
    rest_bits   = 14'd2 * MSG_BYTE_W'(rest) * MSG_BYTE_W'(mantissa);
    bfp_msg_bytes = MSG_BYTE_W'(blocks) * block_bytes
                  + ((rest != 4'd0) ? 14'd1 + ((rest_bits + 14'd7) >> 3) : 14'd0);
  endfunction

  // 15 * m
  function automatic logic [IQ_BYTE_W-1:0] option_iq_bytes(input logic [OPTION_W-1:0] option);
    logic [IQ_BYTE_W-1:0] m;
    m = IQ_BYTE_W'(option_mult(option));
    option_iq_bytes = (m << 4) - m;
  endfunction

endpackage
