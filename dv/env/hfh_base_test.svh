class hfh_base_test;
  hfh_env env;
  string  name;

  function new(hfh_env env, string name);
    this.env = env;
    this.name = name;
  endfunction

  virtual task body();
    hfh_log::error($sformatf("test %s has no body", name));
  endtask

  // Reads and comparisons after the traffic has drained
  virtual task final_checks();
  endtask

  task run();
    int unsigned reset_cycles;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    hfh_log::info($sformatf("test %s seed %0d", name, env.seed));
    env.run();
    env.reset_dut(reset_cycles);
    env.regs.wait_pool_ready();
    body();
    final_checks();
    env.finish();
  endtask
endclass
