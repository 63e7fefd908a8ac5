package ul_tests_pkg;
  import hfh_pkg::*;
  import hfh_regs_pkg::*;
  import hfh_env_pkg::*;

  `include "ul_base_test.svh"
  `include "ul_option_test.svh"

  function automatic hfh_base_test ul_create_test(string name, hfh_env env);
    ul_option_test option_test;
    for (int unsigned option = 1; option <= 10; option++)
      if (name == $sformatf("ul_option%0d", option)) begin
        option_test = new(env, name, option);
        return option_test;
      end
    if (name == "ul_option7a") begin
      option_test = new(env, name, 11);
      return option_test;
    end
    return null;
  endfunction
endpackage
