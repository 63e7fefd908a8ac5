package ul_tests_pkg;
  import hfh_pkg::*;
  import hfh_flow_cfg_pkg::*;
  import hfh_regs_pkg::*;
  import hfh_env_pkg::*;

  `include "ul_base_test.svh"
  `include "ul_option_test.svh"
  `include "ul_traffic_tests.svh"
  `include "ul_fault_tests.svh"
  `include "ul_protect_tests.svh"
  `include "ul_option_change_test.svh"
  `include "reg_refusal_tests.svh"
  `include "ul_cover_tests.svh"
  `include "ul_deadline_stall_tests.svh"
  `include "ul_tick_resync_tests.svh"
  `include "ul_rfn_gap_tests.svh"

  function automatic hfh_base_test ul_create_test(string name, hfh_env env);
    ul_option_test option_test;
    ul_deadline_stall_test deadline_stall;
    ul_tick_resync_test tick_resync;
    ul_rfn_gap_test rfn_gap;
    ul_eth_write_test eth_write;
    if (name.substr(0, 10) == "ul_rfn_gap_") begin
      rfn_gap = new(env, name);
      return rfn_gap;
    end
    if (name.substr(0, 14) == "ul_tick_resync_") begin
      tick_resync = new(env, name);
      return tick_resync;
    end
    if (name.substr(0, 12) == "ul_eth_write_") begin
      eth_write = new(env, name);
      return eth_write;
    end
    if (name.substr(0, 17) == "ul_deadline_stall_") begin
      deadline_stall = new(env, name);
      return deadline_stall;
    end
    for (int unsigned option = 1; option <= 10; option++)
      if (name == $sformatf("ul_option%0d", option)) begin
        option_test = new(env, name, option);
        return option_test;
      end
    if (name == "ul_option7a") begin
      option_test = new(env, name, 11);
      return option_test;
    end
    case (name)
      "ul_rfn_wrap": begin
        ul_rfn_wrap_test test = new(env, name);
        return test;
      end
      "ul_rfn_wrap_frame": begin
        ul_rfn_wrap_test test = new(env, name, 1'b1);
        return test;
      end
      "ul_port2_faults": begin
        ul_port_faults_test test = new(env, name, 2);
        return test;
      end
      "ul_port3_faults": begin
        ul_port_faults_test test = new(env, name, 3);
        return test;
      end
      "ul_no_timing": begin
        option_test = new(env, name, 6, 1'b0);
        return option_test;
      end
      "ul_mixed_ports": begin
        ul_mixed_ports_test test = new(env, name);
        return test;
      end
      "ul_random": begin
        ul_random_test test = new(env, name);
        return test;
      end
      "ul_flows64": begin
        ul_flows64_test test = new(env, name);
        return test;
      end
      "ul_concat_length": begin
        ul_concat_test test = new(env, name, 1'b1);
        return test;
      end
      "ul_concat_messages": begin
        ul_concat_test test = new(env, name, 1'b0);
        return test;
      end
      "ul_min_frames": begin
        ul_min_frames_test test = new(env, name);
        return test;
      end
      "ul_wrap": begin
        ul_wrap_test test = new(env, name);
        return test;
      end
      "ul_backpressure_random": begin
        ul_backpressure_test test = new(env, name, READY_RANDOM);
        return test;
      end
      "ul_backpressure_bursts": begin
        ul_backpressure_test test = new(env, name, READY_BURSTS);
        return test;
      end
      "ul_aligned_opt9": begin
        ul_aligned_test test = new(env, name, 9);
        return test;
      end
      "ul_aligned_opt10": begin
        ul_aligned_test test = new(env, name, 10);
        return test;
      end
      "ul_latency": begin
        ul_aligned_test test = new(env, name, 9, 3000.0);
        return test;
      end
      "ul_pick_rate": begin
        ul_pick_rate_test test = new(env, name);
        return test;
      end
      "ul_discontinuity": begin
        ul_discontinuity_test test = new(env, name);
        return test;
      end
      "ul_overrun": begin
        ul_overrun_test test = new(env, name);
        return test;
      end
      "ul_reset": begin
        ul_reset_test test = new(env, name);
        return test;
      end
      "ul_reset_random": begin
        ul_reset_random_test test = new(env, name);
        return test;
      end
      "ul_late_config": begin
        ul_late_config_test test = new(env, name);
        return test;
      end
      "ul_deadline": begin
        ul_deadline_test test = new(env, name);
        return test;
      end
      "ul_resync": begin
        ul_resync_test test = new(env, name);
        return test;
      end
      "ul_after_dl_switch": begin
        ul_after_dl_switch_test test = new(env, name);
        return test;
      end
      "ul_bfn_opt9": begin
        ul_bfn_test test = new(env, name, '{9, 9, 9, 9}, 0, 16);
        return test;
      end
      "ul_bfn_mixed": begin
        ul_bfn_test test = new(env, name, '{3, 5, 7, 8}, 100, 2);
        return test;
      end
      "ul_rst_n": begin
        ul_rst_n_test test = new(env, name);
        return test;
      end
      "ul_flow_toggle": begin
        ul_flow_toggle_test test = new(env, name);
        return test;
      end
      "ul_ring_protect_opt1": begin
        ul_ring_protect_test test = new(env, name, '{1, 1, 1, 1}, 20);
        return test;
      end
      "ul_ring_protect_opt10": begin
        ul_ring_protect_test test = new(env, name, '{10, 10, 0, 0}, 20);
        return test;
      end
      "ul_ring_protect_opt10_max": begin
        ul_ring_protect_test test = new(env, name, '{10, 0, 0, 0}, 48);
        return test;
      end
      "ul_deadline_first_beat": begin
        ul_deadline_first_beat_test test = new(env, name);
        return test;
      end
      "ul_reset_in_bf": begin
        ul_reset_in_bf_test test = new(env, name);
        return test;
      end
      "ul_option_change": begin
        ul_option_change_test test = new(env, name, 1'b0);
        return test;
      end
      "ul_option_change_flows_on": begin
        ul_option_change_test test = new(env, name, 1'b1);
        return test;
      end
      "reg_compressed_minimal": begin
        reg_compressed_refusal_test test = new(env, name, 1'b0);
        return test;
      end
      "ul_table_switch": begin
        ul_table_switch_test test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
