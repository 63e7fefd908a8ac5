module tb #(
    parameter bit HFH_COMPRESSION = 1'b1,
    parameter bit HFH_CW_TUNNEL   = 1'b1
);
  import hfh_pkg::*;
  import hfh_env_pkg::*;

  logic clk;

  hfh_top_if top_if (.clk(clk));

  // 334.08 MHz
  initial begin
    clk = 1'b0;
    forever begin
      #1497 clk = 1'b1;
      #1496 clk = 1'b0;
    end
  end

  hfh_top #(
    .HFH_COMPRESSION(HFH_COMPRESSION),
    .HFH_CW_TUNNEL  (HFH_CW_TUNNEL)
  ) dut (
    .clk                (clk),
    .rst_n              (top_if.rst_n),
    .pcs_hfh_rx_valid   (top_if.pcs_hfh_rx_valid),
    .pcs_hfh_rx_data    (top_if.pcs_hfh_rx_data),
    .pcs_hfh_rx_bf_start(top_if.pcs_hfh_rx_bf_start),
    .pcs_hfh_rx_z       (top_if.pcs_hfh_rx_z),
    .pcs_hfh_rx_x       (top_if.pcs_hfh_rx_x),
    .pcs_hfh_rx_sync    (top_if.pcs_hfh_rx_sync),
    .hfh_pcs_tx_valid   (top_if.hfh_pcs_tx_valid),
    .hfh_pcs_tx_data    (top_if.hfh_pcs_tx_data),
    .hfh_pcs_tx_bf_start(top_if.hfh_pcs_tx_bf_start),
    .hfh_pcs_tx_z       (top_if.hfh_pcs_tx_z),
    .hfh_pcs_tx_x       (top_if.hfh_pcs_tx_x),
    .hfh_mac_tx_tvalid  (top_if.hfh_mac_tx_tvalid),
    .mac_hfh_tx_tready  (top_if.mac_hfh_tx_tready),
    .hfh_mac_tx_tdata   (top_if.hfh_mac_tx_tdata),
    .hfh_mac_tx_tkeep   (top_if.hfh_mac_tx_tkeep),
    .hfh_mac_tx_tlast   (top_if.hfh_mac_tx_tlast),
    .mac_hfh_rx_tvalid  (top_if.mac_hfh_rx_tvalid),
    .hfh_mac_rx_tready  (top_if.hfh_mac_rx_tready),
    .mac_hfh_rx_tdata   (top_if.mac_hfh_rx_tdata),
    .mac_hfh_rx_tkeep   (top_if.mac_hfh_rx_tkeep),
    .mac_hfh_rx_tlast   (top_if.mac_hfh_rx_tlast),
    .mac_hfh_rx_tuser   (top_if.mac_hfh_rx_tuser),
    .tu_hfh_rf_start    (top_if.tu_hfh_rf_start),
    .tu_hfh_rfn         (top_if.tu_hfh_rfn),
    .apb_hfh_psel       (top_if.apb_hfh_psel),
    .apb_hfh_penable    (top_if.apb_hfh_penable),
    .apb_hfh_pwrite     (top_if.apb_hfh_pwrite),
    .apb_hfh_paddr      (top_if.apb_hfh_paddr),
    .apb_hfh_pwdata     (top_if.apb_hfh_pwdata),
    .hfh_apb_prdata     (top_if.hfh_apb_prdata),
    .hfh_apb_pready     (top_if.hfh_apb_pready),
    .hfh_apb_pslverr    (top_if.hfh_apb_pslverr),
    .hfh_irq            (top_if.hfh_irq)
  );

  // The folders of one build share this binary, and +SUITE names the folder whose
  // test factory gets +TEST. The test is built before the inputs go idle because
  // a test may hold rst_n low from time 0.
  initial begin
    string        suite;
    string        test_name;
    int unsigned  seed;
    hfh_env       env;
    hfh_base_test test;
    if (!$value$plusargs("SUITE=%s", suite)) suite = "";
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env = new(top_if, seed);
    test = tb_suites_pkg::create_test(suite, test_name, env);
    env.idle_inputs();
    if (test == null) begin
      $display("unknown test %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
    test.run();
  end

endmodule
