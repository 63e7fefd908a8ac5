// Early and late judgement around the first lock and numbering jumps
class dl_numbering_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    dl.model.error("test body not written");
  endtask
endclass
