// Whole flow formats as software writes them, for the testbenches.
package hfh_flow_cfg_pkg;
  import hfh_pkg::*;

  typedef struct packed {
    logic                   enable;
    logic [PORT_W-1:0]      port;
    logic [WIDTH_W-1:0]     width;    // sample width w on the CPRI side
    logic [SAMPLES_W-1:0]   samples;  // k
    logic [NLOG_W-1:0]      n_log2;
    logic                   compressed;
    logic [WIDTH_W-1:0]     mantissa; // M, 8 to 16, used when compressed
    logic [BUDGET_W-1:0]    budget;   // deadline budget in BFs
  } hfh_ul_flow_cfg_t;

  typedef struct packed {
    logic                   enable;
    logic [PORT_W-1:0]      port;
    logic [WIDTH_W-1:0]     width;
    logic [SAMPLES_W-1:0]   samples;
    logic [NLOG_W-1:0]      n_log2;
    logic                   compressed;
    logic [WIDTH_W-1:0]     mantissa;    // used when compressed
    logic [MSG_BYTE_W-1:0]  slot_bytes;  // ring bytes per message slot
    logic [MAP_W-1:0]       map_base;
    logic [MAP_W-1:0]       map_size;
    logic [SEQ_W-1:0]       seq_window;
  } hfh_dl_flow_cfg_t;

endpackage
