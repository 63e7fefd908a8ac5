package dl_tests_pkg;
  import hfh_pkg::*;
  import hfh_regs_pkg::*;
  import hfh_env_pkg::*;

  // DOWNLINK ENVIRONMENT
  `include "dl_types.svh"
  `include "dl_message.svh"
  `include "dl_frame.svh"
  `include "dl_time.svh"
  `include "dl_capture.svh"
  `include "dl_mac_driver.svh"
  `include "dl_model.svh"
  `include "dl_pcs_monitor.svh"
  `include "dl_traffic.svh"
  `include "dl_env.svh"

  // TESTS
  `include "dl_base_test.svh"
  `include "dl_traffic_tests.svh"

  function automatic hfh_base_test dl_create_test(string name, hfh_env env);
    case (name)
      "dl_one_flow": begin
        dl_one_flow_test test = new(env, name);
        return test;
      end
      "dl_many_flows": begin
        dl_many_flows_test test = new(env, name);
        return test;
      end
      "dl_reorder": begin
        dl_reorder_test test = new(env, name);
        return test;
      end
      "dl_duplicate": begin
        dl_duplicate_test test = new(env, name);
        return test;
      end
      "dl_bad_frame": begin
        dl_bad_frame_test test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
