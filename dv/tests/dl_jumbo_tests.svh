// Downlink frames of up to 4,000 octets with MAX_DATA_FIELD raised, and one
// frame above the raised limit that is dropped whole
class dl_jumbo_test extends dl_base_test;
  localparam int unsigned JUMBO_DATA_FIELD = 4000;

  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bit [31:0] value;
    dl_frame oversize;

    set_eth(1'b0, JUMBO_DATA_FIELD);
    set_port(0, 7);
    for (int flow = 0; flow < 4; flow++) begin
      set_flow(flow, 0, 16, 12, 3);
      add_entry(0, flow);
    end

    // Messages of 396 octets on the wire, ten to a frame
    traffic.lead_min = 30 * BF_CYCLES;
    traffic.lead_max = 40 * BF_CYCLES;
    traffic.pack_messages = 16;
    traffic.pack_window = 24 * BF_CYCLES;
    start();
    traffic.use_enabled_flows();
    standard_traffic(bfs);
    run_bfs(60);

    // Eleven messages make a data field of 4,356 octets
    begin
      longint first = port_bf(0) + 300;
      first -= first % 8;
      oversize = dl.model.new_frame();
      for (int i = 0; i < 11; i++) oversize.add(dl.model.new_message(0, first + 8 * i, i));
      oversize.due_cycle = longint'(env.cycle) + 4 * BF_CYCLES;
      dl.driver.push(oversize);
    end
    finish_traffic();

    env.regs.read_global_counter(HFH_GCNT_RX_OVERSIZE, value);
    if (value != 1) hfh_log::error($sformatf("RX_OVERSIZE counter %0d, one frame sent", value));
  endtask
endclass
