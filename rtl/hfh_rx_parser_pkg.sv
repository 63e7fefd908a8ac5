// Types shared by the submodules of the downlink receive parser.
package hfh_rx_parser_pkg;
  import hfh_pkg::*;

  // SIZES
  localparam int unsigned OFFSET_W = 18;  // byte offset in the data field
  localparam int unsigned BEAT_IDX_W = 13;  // beat number in the data field
  localparam int unsigned NBYTES_W = 6;  // 0 to 32 bytes in a beat
  localparam int unsigned MSG_IDX_W = 6;  // message number in the frame
  localparam int unsigned MSG_CNT_W = 7;  // 0 to 64 messages
  localparam int unsigned LIST_IDX_W = 7;  // commit list entry
  localparam int unsigned LIST_DEPTH = 128;
  localparam int unsigned FRAMES_IN_FLIGHT = 8;
  localparam int unsigned RING_BYTE_W = 22;  // s * M
  localparam int unsigned RING_ROW_W = RING_BYTE_W - 5;
  localparam int unsigned FRAME_BYTES_W = 15;  // saturating frame length
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned ETH_VLAN_HDR_BYTES = 18;
  localparam int unsigned MSG_ALL_HDR_BYTES = ECPRI_HDR_BYTES + MSG_HDR_BYTES;
  localparam logic [15:0] VLAN_TPID = 16'h8100;
  localparam int unsigned Z_MAX = Z_COUNT - 1;

  // Beat from the ingress FIFO, frame bytes from lane 0
  typedef struct packed {
    logic [AXIS_W-1:0]   data;
    logic [NBYTES_W-1:0] nbytes;
    logic                last;
    logic                user;
  } hfh_rp_in_beat_t;

  typedef struct packed {
    logic filtered;
    logic runt;
    logic bad;
    logic oversize;
  } hfh_rp_frame_flags_t;

  // Beat of the data field, data field byte 32i+j in lane j of beat i
  typedef struct packed {
    logic [AXIS_W-1:0]   data;
    logic [NBYTES_W-1:0] nbytes;
    logic                last;
  } hfh_rp_beat_t;

  // Common header and message header as received
  typedef struct packed {
    logic [3:0]  revision;
    logic        concat;
    logic [7:0]  msg_type;
    logic [15:0] payload_size;
    logic [7:0]  flow_byte;
    logic [15:0] seq;
    logic [7:0]  rfn;
    logic [7:0]  z;
    logic [7:0]  x;
    logic [7:0]  format;
    logic [7:0]  n_byte;
  } hfh_rp_header_t;

  typedef struct packed {
    hfh_rp_frame_flags_t  flags;
    logic                 overrun;
    logic                 excess;
    logic [MSG_CNT_W-1:0] keep;     // leading messages that may commit
  } hfh_rp_frame_end_t;

  // Walker output, one message header or the end of a frame
  typedef struct packed {
    logic                 end_marker;
    hfh_rp_header_t       header;
    logic [OFFSET_W-1:0]  data_offset;
    logic [MSG_IDX_W-1:0] index;
    hfh_rp_frame_end_t    frame_end;
  } hfh_rp_desc_t;

  // First failing check other than the sequence window, which is applied at commit
  typedef enum logic [2:0] {
    RP_OK        = 3'd0,
    RP_REVISION  = 3'd1,
    RP_UNKNOWN   = 3'd2,
    RP_FORMAT    = 3'd3,
    RP_LATE      = 3'd4,
    RP_EARLY     = 3'd5,
    RP_DUPLICATE = 3'd6,
    RP_TUNNEL    = 3'd7   // control-word message for the tunnel
  } hfh_rp_status_e;

  // Commit list entry number, which names a message from check 4 to its decision
  typedef logic [LIST_IDX_W-1:0] hfh_rp_tag_t;

  // Commit list entry
  typedef struct packed {
    hfh_rp_status_e          status;
    logic [FLOW_W-1:0] flow;
    logic [PORT_W-1:0]       port;
    logic [MSG_SLOT_W-1:0]   slot;
    logic [RFN_LOW_W-1:0]    rfn;
    logic [Z_W-1:0]          z;
    logic [X_W-1:0]          x;
    logic [SEQ_W-1:0]        seq;
    logic                    flushing;  // its flow was being flushed at check 4
  } hfh_rp_entry_t;

  // A control-word message has no ring position, so its ring byte field carries the
  // header bytes that the entry does not hold. Its data byte field holds payload size
  // bits 13:0 instead of the data bytes.
  typedef struct packed {
    logic [1:0] flow_high;     // flow byte bits 7:6
    logic [1:0] payload_high;  // payload size bits 15:14
    logic [7:0] format;
    logic [7:0] n_byte;
  } hfh_rp_cw_fields_t;

  // Checked message, or the end of a frame
  typedef struct packed {
    logic                   end_marker;
    hfh_rp_entry_t          entry;
    logic                   write;
    logic [MSG_IDX_W-1:0]   index;
    hfh_rp_tag_t            list_index;
    logic [OFFSET_W-1:0]    data_offset;
    logic [MSG_BYTE_W-1:0]  data_bytes;
    logic [RING_BYTE_W-1:0] ring_byte;
    hfh_rp_frame_end_t      frame_end;
  } hfh_rp_msg_t;

endpackage
