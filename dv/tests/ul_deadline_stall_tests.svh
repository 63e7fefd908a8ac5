// Deadline and drop counts across long and repeated MAC stalls
class ul_deadline_stall_test extends ul_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    $error("test body not written");
  endtask
endclass
