`timescale 1ps / 1ps

module hfh_netlist_reset_tb;
  import hfh_pkg::*;
  import hfh_regs_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned NUM_CONTROLS = 5 + 2 * NUM_PORTS;

  logic                             clk;
  logic                             rst_n;
  logic [NUM_PORTS-1:0]             pcs_hfh_rx_valid;
  logic [NUM_PORTS*BEAT_W-1:0]      pcs_hfh_rx_data;
  logic [NUM_PORTS-1:0]             pcs_hfh_rx_bf_start;
  logic [NUM_PORTS*Z_W-1:0]         pcs_hfh_rx_z;
  logic [NUM_PORTS*X_W-1:0]         pcs_hfh_rx_x;
  logic [NUM_PORTS-1:0]             pcs_hfh_rx_sync;
  wire  [NUM_PORTS-1:0]             hfh_pcs_tx_valid;
  wire  [NUM_PORTS*BEAT_W-1:0]      hfh_pcs_tx_data;
  wire  [NUM_PORTS-1:0]             hfh_pcs_tx_bf_start;
  wire  [NUM_PORTS*Z_W-1:0]         hfh_pcs_tx_z;
  wire  [NUM_PORTS*X_W-1:0]         hfh_pcs_tx_x;
  wire                              hfh_mac_tx_tvalid;
  logic                             mac_hfh_tx_tready;
  wire  [AXIS_W-1:0]                hfh_mac_tx_tdata;
  wire  [AXIS_KEEP_W-1:0]           hfh_mac_tx_tkeep;
  wire                              hfh_mac_tx_tlast;
  logic                             mac_hfh_rx_tvalid;
  wire                              hfh_mac_rx_tready;
  logic [AXIS_W-1:0]                mac_hfh_rx_tdata;
  logic [AXIS_KEEP_W-1:0]           mac_hfh_rx_tkeep;
  logic                             mac_hfh_rx_tlast;
  logic                             mac_hfh_rx_tuser;
  logic                             tu_hfh_rf_start;
  logic [RFN_W-1:0]                 tu_hfh_rfn;
  logic                             apb_hfh_psel;
  logic                             apb_hfh_penable;
  logic                             apb_hfh_pwrite;
  logic [APB_ADDR_W-1:0]            apb_hfh_paddr;
  logic [APB_DATA_W-1:0]            apb_hfh_pwdata;
  wire  [APB_DATA_W-1:0]            hfh_apb_prdata;
  wire                              hfh_apb_pready;
  wire                              hfh_apb_pslverr;
  wire                              hfh_irq;

  hfh_top dut (.*);

  // 334.08 MHz
  initial begin
    clk = 1'b0;
    forever begin
      #1497 clk = 1'b1;
      #1496 clk = 1'b0;
    end
  end

  // CONTROL OUTPUTS
  wire [NUM_CONTROLS-1:0] control = {
    hfh_pcs_tx_bf_start,
    hfh_pcs_tx_valid,
    hfh_irq,
    hfh_apb_pslverr,
    hfh_apb_pready,
    hfh_mac_rx_tready,
    hfh_mac_tx_tvalid
  };

  function automatic string control_name(int unsigned index);
    case (index)
      0: return "hfh_mac_tx_tvalid";
      1: return "hfh_mac_rx_tready";
      2: return "hfh_apb_pready";
      3: return "hfh_apb_pslverr";
      4: return "hfh_irq";
      default:
      if (index < 5 + NUM_PORTS) return $sformatf("hfh_pcs_tx_valid[%0d]", index - 5);
      else return $sformatf("hfh_pcs_tx_bf_start[%0d]", index - 5 - NUM_PORTS);
    endcase
  endfunction

  int unsigned cycle;
  int unsigned check_cycles;
  int unsigned errors;
  bit          id_failed;
  int unsigned unknown_at[NUM_CONTROLS];

  task automatic check_controls();
    for (int unsigned bit_index = 0; bit_index < NUM_CONTROLS; bit_index++) begin
      if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
        if (unknown_at[bit_index] == 0) begin
          $display("cycle %0d: %s is %b after reset", cycle, control_name(bit_index),
                   control[bit_index]);
          unknown_at[bit_index] = cycle;
        end
        errors++;
      end
    end
  endtask

  // APB read of ID with its setup phase in the first cycle after reset
  task automatic read_id();
    apb_hfh_psel  = 1'b1;
    apb_hfh_paddr = APB_ADDR_W'(HFH_ID);
    @(negedge clk);
    apb_hfh_penable = 1'b1;

    // Sampled in mid-cycle, because the zero-delay netlist changes its outputs
    // in the time step of the clock edge
    #1;
    while (hfh_apb_pready !== 1'b1 && cycle < 64) begin
      @(negedge clk);
      #1;
    end
    if (hfh_apb_prdata !== HFH_ID_VALUE || hfh_apb_pslverr !== 1'b0) begin
      $display("ID read returns %h with pslverr %b", hfh_apb_prdata, hfh_apb_pslverr);
      id_failed = 1'b1;
    end
    @(negedge clk);
    apb_hfh_psel    = 1'b0;
    apb_hfh_penable = 1'b0;
  endtask

  always @(negedge clk) cycle <= cycle + 1;

  // Every input idle from time 0 and rst_n falling before the first clock
  // edge, as the top-level testbench does, with every flop and macro at X
  initial begin
    if (!$value$plusargs("CYCLES=%d", check_cycles)) check_cycles = 1000;
    cycle               = 0;
    errors              = 0;
    id_failed           = 1'b0;
    pcs_hfh_rx_valid    = '0;
    pcs_hfh_rx_data     = '0;
    pcs_hfh_rx_bf_start = '0;
    pcs_hfh_rx_z        = '0;
    pcs_hfh_rx_x        = '0;
    pcs_hfh_rx_sync     = '0;
    mac_hfh_tx_tready   = 1'b0;
    mac_hfh_rx_tvalid   = 1'b0;
    mac_hfh_rx_tdata    = '0;
    mac_hfh_rx_tkeep    = '0;
    mac_hfh_rx_tlast    = 1'b0;
    mac_hfh_rx_tuser    = 1'b0;
    tu_hfh_rf_start     = 1'b0;
    tu_hfh_rfn          = '0;
    apb_hfh_psel        = 1'b0;
    apb_hfh_penable     = 1'b0;
    apb_hfh_pwrite      = 1'b0;
    apb_hfh_paddr       = '0;
    apb_hfh_pwdata      = '0;
    #100 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    fork
      read_id();
      repeat (check_cycles) begin
        @(negedge clk);
        #1 check_controls();
      end
    join

    $display("%0d unknown control output samples in %0d cycles after reset", errors,
             check_cycles);
    if (errors == 0 && !id_failed) $display("NETLIST RESET PASSED");
    else $display("NETLIST RESET FAILED");
    $finish;
  end

endmodule
