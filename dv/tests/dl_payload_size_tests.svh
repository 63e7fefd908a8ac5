// Payload sizes outside the data range in the middle of a chain
class dl_payload_size_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    dl.model.error("test body not written");
  endtask
endclass
