// Messages that arrive before a port's numbering has begun
class dl_prelock_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    $fatal(1, "%s: not written", name);
  endtask
endclass
