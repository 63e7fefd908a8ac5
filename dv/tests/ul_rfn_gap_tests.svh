// Radio frame prediction across BFs lost to a fall of sync
class ul_rfn_gap_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    $fatal(1, "%s: not written", name);
  endtask
endclass
