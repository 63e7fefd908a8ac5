package hfh_env_pkg;
  timeunit 1ps;
  timeprecision 1ps;

  import hfh_pkg::*;
  import hfh_flow_cfg_pkg::*;
  import hfh_regs_pkg::*;

  // CORE
  `include "hfh_env_util.svh"
  `include "hfh_apb_driver.svh"
  `include "hfh_cfg.svh"
  `include "hfh_timing_model.svh"
  `include "hfh_pcs_rx_model.svh"
  `include "hfh_mac_tx_model.svh"
  `include "hfh_pcap_writer.svh"

  // COMPRESSION
  `include "hfh_bfp_model.svh"

  // UPLINK
  `include "hfh_ul_model.svh"
  `include "hfh_ul_scoreboard.svh"

  // CONTROL-WORD TUNNEL
  `include "hfh_cw_ul.svh"
  `include "hfh_cw_dl.svh"
  `include "hfh_mac_rx_wire.svh"

  // ENVIRONMENT
  `include "hfh_reg_helper.svh"
  `include "hfh_env.svh"
  `include "hfh_base_test.svh"

endpackage
