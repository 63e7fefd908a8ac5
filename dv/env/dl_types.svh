// DOWNLINK OUTCOMES
typedef enum int {
  DL_ACCEPTED  = 0,
  DL_LATE      = 1,
  DL_EARLY     = 2,
  DL_DUPLICATE = 3,
  DL_SEQUENCE  = 4,
  DL_FORMAT    = 5,
  DL_UNKNOWN   = 6,
  DL_REVISION  = 7,
  DL_POOL      = 8,
  DL_CHAIN     = 9,   // behind a chain overrun
  DL_EXCESS    = 10,  // 65th message or later
  DL_FRAME     = 11,  // frame filtered, oversize or bad
  DL_DISCARDED = 12   // stored, then cleared by renumbering or reset
} dl_outcome_e;

localparam int DL_NUM_OUTCOMES = 13;
typedef bit [DL_NUM_OUTCOMES-1:0] dl_mask_t;

typedef enum int {
  DL_CHECK_NO    = 0,
  DL_CHECK_MAYBE = 1,
  DL_CHECK_YES   = 2
} dl_check_e;

// Per-flow counters in register order
localparam int DL_NUM_FLOW_CNT = 7;
localparam hfh_pkg::hfh_flow_cnt_e DL_FLOW_CNT[DL_NUM_FLOW_CNT] = '{
  hfh_pkg::CNT_DL_ACCEPTED,
  hfh_pkg::CNT_DL_LATE,
  hfh_pkg::CNT_DL_EARLY,
  hfh_pkg::CNT_DL_DUPLICATE,
  hfh_pkg::CNT_DL_SEQUENCE,
  hfh_pkg::CNT_DL_FORMAT,
  hfh_pkg::CNT_DL_LOST
};

// BF arithmetic with an unwrapped radio frame number. Absolute BF 0 is
// (rfn -4096, Z 0, X 0), so every BF a test reaches is positive.
localparam longint DL_ABS_RFN_BIAS = 4096;
localparam longint DL_BF_PER_HF = 256;
localparam longint DL_BF_PER_RF = 38_400;
localparam longint DL_BF_CYCLES = 87;

function automatic longint dl_abs_bf(longint rfn, longint z, longint x);
  return (rfn + DL_ABS_RFN_BIAS) * DL_BF_PER_RF + z * DL_BF_PER_HF + x;
endfunction

function automatic int dl_abs_rfn(longint abs_bf);
  return int'((abs_bf / DL_BF_PER_RF) % 4096);
endfunction

function automatic int dl_abs_z(longint abs_bf);
  return int'((abs_bf % DL_BF_PER_RF) / DL_BF_PER_HF);
endfunction

function automatic int dl_abs_x(longint abs_bf);
  return int'(abs_bf % DL_BF_PER_HF);
endfunction

function automatic longint dl_floor_div(longint a, longint b);
  longint q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
  return q;
endfunction

function automatic string dl_outcome_names(dl_mask_t mask);
  string text = "";
  for (int i = 0; i < DL_NUM_OUTCOMES; i++) begin
    if (mask[i]) begin
      dl_outcome_e outcome = dl_outcome_e'(i);
      text = {text, (text == "") ? "" : "|", outcome.name()};
    end
  end
  return (text == "") ? "none" : text;
endfunction

// FLOW AND PORT SETUP
class dl_flow_setup;
  bit enable;
  int port;
  int width;
  int samples;
  int n_log2;
  int slot_bytes;
  int map_base;
  int map_size;
  int seq_window;
  bit compressed;
  int mantissa;

  function int n();
    return 1 << n_log2;
  endfunction

  function int container_bits();
    return 2 * width * samples;
  endfunction

  function int data_bytes();
    if (compressed) return int'(hfh_bfp_model::message_bytes(n() * samples, mantissa));
    return (container_bits() * n() + 7) / 8;
  endfunction

  function int ring_bytes();
    return (256 / n()) * slot_bytes;
  endfunction

  function byte unsigned format_byte();
    if (compressed) return byte'(8'h80 | mantissa);
    return byte'(width);
  endfunction
endclass

class dl_table_entry;
  int flow;
  int offset;  // absolute IQ bit offset, also filled for packed ports
endclass

// Entries a port plays from BF from_bf on
class dl_table_epoch;
  longint from_bf;
  dl_table_entry entries[$];
endclass

class dl_port_setup;
  bit enable;
  int option;
  bit flexible;
  longint tx_offset;
  bit [31:0] subchannel2;
  dl_table_entry entries[$];

  // Copies of later switches, oldest first
  dl_table_epoch epochs[$];

  function int mult();
    return int'(hfh_pkg::option_mult(4'(option)));
  endfunction

  function int iq_bits();
    return 120 * mult();
  endfunction

  function int tcw_bytes();
    return int'(hfh_pkg::option_tcw_bytes(4'(option)));
  endfunction
endclass
