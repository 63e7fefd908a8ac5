class hfh_env;
  virtual hfh_top_if vif;
  int unsigned       seed;
  longint unsigned   cycle;
  longint unsigned   cycle_limit = 1_000_000;
  hfh_component      components[$];
  hfh_rng            rng;

  // MODELS
  hfh_cfg            cfg;
  hfh_apb_driver     apb;
  hfh_reg_helper     regs;
  hfh_timing_model   timing;
  hfh_pcs_rx_model   pcs_rx[NUM_PORTS];
  hfh_mac_tx_model   mac_tx;
  hfh_ul_model       ul_model;
  hfh_ul_scoreboard  ul_scoreboard;
  hfh_pcap_writer    ul_pcap;
  bit                reset_at_zero;  // rst_n low from time 0

  function new(virtual hfh_top_if vif, int unsigned seed);
    this.vif = vif;
    this.seed = seed;
    rng = new(seed, 1);
    cfg = new();
    apb = new(vif);
    regs = new(apb, cfg);
    timing = new(vif);
    add(timing);
    foreach (pcs_rx[p]) begin
      pcs_rx[p] = new(vif, p, seed);
      add(pcs_rx[p]);
    end
    mac_tx = new(vif, seed);
    add(mac_tx);

    // Uplink checking
    ul_model = new(cfg);
    ul_scoreboard = new(cfg, ul_model, "ul_model.jsonl");
    ul_scoreboard.timing = timing;
    ul_pcap = new("ul.pcap");
    foreach (pcs_rx[p]) pcs_rx[p].add_listener(ul_model);
    mac_tx.add_listener(ul_scoreboard);
    mac_tx.add_listener(ul_pcap);
    regs.ul_model = ul_model;
  endfunction

  function void add(hfh_component component);
    components.push_back(component);
  endfunction

  // Inputs at time 0, before the first clock edge
  function void idle_inputs();
    vif.rst_n = !reset_at_zero;
    vif.pcs_hfh_rx_valid = '0;
    vif.pcs_hfh_rx_data = '0;
    vif.pcs_hfh_rx_bf_start = '0;
    vif.pcs_hfh_rx_z = '0;
    vif.pcs_hfh_rx_x = '0;
    vif.pcs_hfh_rx_sync = '0;
    vif.mac_hfh_tx_tready = 1'b0;
    vif.mac_hfh_rx_tvalid = 1'b0;
    vif.mac_hfh_rx_tdata = '0;
    vif.mac_hfh_rx_tkeep = '0;
    vif.mac_hfh_rx_tlast = 1'b0;
    vif.mac_hfh_rx_tuser = 1'b0;
    vif.tu_hfh_rf_start = 1'b0;
    vif.tu_hfh_rfn = '0;
    apb.idle();
  endfunction

  // CYCLE LOOP
  task automatic run();
    fork
      forever begin
        @(negedge vif.clk);
        cycle++;
        hfh_log::cycle = cycle;
        foreach (components[i]) components[i].drive(cycle);
        #1;
        foreach (components[i]) components[i].sample(cycle);
        if (cycle >= cycle_limit) begin
          hfh_log::error($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
          finish();
        end
      end
    join_none
  endtask

  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(negedge vif.clk);
  endtask

  task automatic wait_until(longint unsigned target);
    while (cycle < target) @(negedge vif.clk);
  endtask

  // RESET
  // rst_n falls and rises at falling clock edges. With access_at_release an
  // APB read of ID has its setup phase in the first cycle with rst_n high.
  task automatic reset_dut(int unsigned cycles = 8, bit access_at_release = 1'b0);
    // Power-on reset falls before the first clock edge, so every asynchronous
    // reset sees a falling edge whatever the random initial state.
    if (cycle == 0) #100;
    else @(negedge vif.clk);
    vif.rst_n = 1'b0;
    foreach (components[i]) components[i].reset();
    cfg.set_defaults();
    ul_model.reset();
    ul_scoreboard.reset();
    regs.reset();
    wait_cycles(cycles - 1);
    if (access_at_release)
      fork
        begin
          bit [31:0] value;
          regs.read(HFH_ID, value);
          if (value != HFH_ID_VALUE)
            hfh_log::error($sformatf("ID read at the end of reset returns 0x%08x", value));
        end
      join_none
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  // END OF TEST
  function void report();
    foreach (components[i]) components[i].report();
  endfunction

  function void finish();
    ul_pcap.close();
    ul_scoreboard.close();
    report();
    if (hfh_log::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", hfh_log::errors);
    $finish;
  endfunction
endclass
