// Z wrapping 149 to 0 with the radio frame number wrapping 4095 to 0
class dl_z_wrap_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    start_rfn = 12'd0;

    // The port trails local time by 90 BFs, so it starts near the end of
    // radio frame 4095
    set_eth();
    set_port(0, 5, 90 * BF_CYCLES + 21);
    set_port(1, 2, 60 * BF_CYCLES);
    set_flow(0, 0, 16, 4, 0);
    set_flow(1, 0, 12, 2, 2);
    set_flow(2, 0, 9, 3, 4);
    set_flow(3, 1, 8, 2, 3);
    for (int f = 0; f < 3; f++) add_entry(0, f);
    add_entry(1, 3);
    traffic.lead_min = 6 * BF_CYCLES;
    traffic.lead_max = 30 * BF_CYCLES;
    start();
    if (dl_abs_rfn(port_bf(0)) != 4095 || dl_abs_z(port_bf(0)) != 149)
      dl.model.error($sformatf("port 0 at rfn %0d Z %0d, not before the wrap",
                               dl_abs_rfn(port_bf(0)), dl_abs_z(port_bf(0))));
    traffic.use_enabled_flows();
    standard_traffic(bfs);
    finish_traffic();
  endtask
endclass

// Two option-10 ports with aligned BF starts
class dl_option10_test extends dl_base_test;
  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    set_eth();
    set_port(0, 10, 517);
    set_port(1, 10, 517, 1'b0);
    for (int f = 0; f < 12; f++) set_flow(f, f / 6, 16, 30, f % 4);
    for (int f = 0; f < 6; f++) add_entry(0, f);
    begin
      int flows[$] = '{6, 7, 8, 9, 10, 11};
      place_flexible(1, flows);
    end
    start();
    traffic.use_enabled_flows();
    standard_traffic(bfs);
    finish_traffic();
  endtask
endclass

// Every flow in the same phase, 32 us of delay variation at 96 units
class dl_buffer_test extends dl_base_test;
  bit sampling;

  function new(hfh_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    set_eth();
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, 9, 0);
    for (int f = 0; f < NUM_FLOWS; f++) set_flow(f, f / 16, 15, 6, 3);  // 180-bit containers
    for (int f = 0; f < NUM_FLOWS; f++) add_entry(f / 16, f);

    // 32 us is 10,692 cycles on top of the shortest lead
    traffic.lead_min = 4 * BF_CYCLES;
    traffic.lead_max = traffic.lead_min + 10_692;
    traffic.pack_window = 16;
    start();
    traffic.use_enabled_flows();
    bfs = 320;
    standard_traffic(bfs);
    sampling = 1'b1;
    fork
      while (sampling) begin
        dl.sample_pages();
        env.wait_cycles(BF_CYCLES / 2);
      end
    join_none
    finish_traffic();
    sampling = 1'b0;
    hfh_log::metric("dl_peak_pages", $sformatf("%0d", dl.peak_pages));
    hfh_log::info($sformatf("peak %0d of %0d pool pages", dl.peak_pages, dl.pool_pages));
  endtask

  virtual task final_checks();
    super.final_checks();
    foreach (dl.model.messages[i]) begin
      if (dl.model.messages[i].mask != (dl_mask_t'(1) << DL_ACCEPTED)) begin
        dl.model.error($sformatf("%s not accepted: %s", dl.model.messages[i].describe(),
                                 dl_outcome_names(dl.model.messages[i].mask)));
        break;
      end
    end
  endtask
endclass
