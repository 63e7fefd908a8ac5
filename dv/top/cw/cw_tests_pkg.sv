package cw_tests_pkg;
  import hfh_pkg::*;
  import hfh_flow_cfg_pkg::*;
  import hfh_regs_pkg::*;
  import hfh_env_pkg::*;

  // UPLINK TEST BASE
  `include "ul_base_test.svh"

  // TUNNEL TESTS
  `include "cw_base_test.svh"
  `include "cw_tests.svh"
  `include "cw_rate_tests.svh"
  `include "cw_comp_tests.svh"

  function automatic hfh_base_test cw_create_test(string name, hfh_env env);
    case (name)
      "cw_ul_option1": begin cw_ul_option_test test = new(env, name, 1); return test; end
      "cw_ul_option2": begin cw_ul_option_test test = new(env, name, 2); return test; end
      "cw_ul_option8": begin cw_ul_option_test test = new(env, name, 8); return test; end
      "cw_ul_option7a": begin cw_ul_option_test test = new(env, name, 11); return test; end
      "cw_ul_faults": begin cw_ul_faults_test test = new(env, name); return test; end
      "cw_design_review": begin cw_design_review_test test = new(env, name); return test; end
      "cw_dl_insert": begin cw_dl_insert_test test = new(env, name); return test; end
      "cw_dl_offsets": begin cw_dl_insert_test test = new(env, name, 1'b1); return test; end
      "cw_dl_checks": begin cw_dl_checks_test test = new(env, name); return test; end
      "cw_counters": begin cw_counters_test test = new(env, name); return test; end
      "cw_rst_n": begin cw_reset_test test = new(env, name, CW_RST_N); return test; end
      "cw_ul_reset": begin cw_reset_test test = new(env, name, CW_UL_RESET); return test; end
      "cw_dl_reset": begin cw_reset_test test = new(env, name, CW_DL_RESET); return test; end
      "cw_renumber_lost": begin cw_renumber_lost_test test = new(env, name); return test; end
      "cw_window_renumber": begin cw_window_renumber_test test = new(env, name); return test; end
      "rx_rate_short_messages": begin rx_rate_test test = new(env, name, RX_SHORT_MESSAGES); return test; end
      "rx_rate_cw": begin rx_rate_test test = new(env, name, RX_CW_BURST); return test; end
      "rx_rate_cw_option1": begin rx_rate_test test = new(env, name, RX_CW_OPTION1); return test; end
      "rx_rate_full_load": begin rx_rate_test test = new(env, name, RX_FULL_LOAD); return test; end
      "comp_cw_design_review_w17m16": begin
        cw_comp_design_review_test test = new(env, name, 17, 5, 16);
        return test;
      end
      "comp_cw_design_review_w20m8": begin
        cw_comp_design_review_test test = new(env, name, 20, 4, 8);
        return test;
      end
      "cw_ul_concat": begin cw_ul_concat_test test = new(env, name); return test; end
      default: return null;
    endcase
  endfunction
endpackage
