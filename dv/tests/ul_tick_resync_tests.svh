// Deadline judging across a resynchronization with a tag backlog
class ul_tick_resync_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    $fatal(1, "%s: not written", name);
  endtask
endclass
