interface hfh_top_if
  import hfh_pkg::*;
(
  input logic clk
);

  logic                             rst_n;

  // CPRI RECEIVE
  logic [NUM_PORTS-1:0]             pcs_hfh_rx_valid;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] pcs_hfh_rx_data;
  logic [NUM_PORTS-1:0]             pcs_hfh_rx_bf_start;
  logic [NUM_PORTS-1:0][Z_W-1:0]    pcs_hfh_rx_z;
  logic [NUM_PORTS-1:0][X_W-1:0]    pcs_hfh_rx_x;
  logic [NUM_PORTS-1:0]             pcs_hfh_rx_sync;

  // CPRI TRANSMIT
  logic [NUM_PORTS-1:0]             hfh_pcs_tx_valid;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] hfh_pcs_tx_data;
  logic [NUM_PORTS-1:0]             hfh_pcs_tx_bf_start;
  logic [NUM_PORTS-1:0][Z_W-1:0]    hfh_pcs_tx_z;
  logic [NUM_PORTS-1:0][X_W-1:0]    hfh_pcs_tx_x;

  // ETHERNET TRANSMIT
  logic                             hfh_mac_tx_tvalid;
  logic                             mac_hfh_tx_tready;
  logic [AXIS_W-1:0]                hfh_mac_tx_tdata;
  logic [AXIS_KEEP_W-1:0]           hfh_mac_tx_tkeep;
  logic                             hfh_mac_tx_tlast;

  // ETHERNET RECEIVE
  logic                             mac_hfh_rx_tvalid;
  logic                             hfh_mac_rx_tready;
  logic [AXIS_W-1:0]                mac_hfh_rx_tdata;
  logic [AXIS_KEEP_W-1:0]           mac_hfh_rx_tkeep;
  logic                             mac_hfh_rx_tlast;
  logic                             mac_hfh_rx_tuser;

  // TIMING
  logic                             tu_hfh_rf_start;
  logic [RFN_W-1:0]                 tu_hfh_rfn;

  // APB
  logic                             apb_hfh_psel;
  logic                             apb_hfh_penable;
  logic                             apb_hfh_pwrite;
  logic [APB_ADDR_W-1:0]            apb_hfh_paddr;
  logic [APB_DATA_W-1:0]            apb_hfh_pwdata;
  logic [APB_DATA_W-1:0]            hfh_apb_prdata;
  logic                             hfh_apb_pready;
  logic                             hfh_apb_pslverr;
  logic                             hfh_irq;

endinterface
