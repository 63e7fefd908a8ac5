// LONG SWEEP LAPS
// One option-9 port whose flows at N = 16 fill the page map with rings of
// 33 or 40 page slots. At every hyperframe boundary each flow's release step
// passes the last three page slots of its ring, which makes the longest laps
// of the release sweep.
class dl_swept_lap_load extends dl_swept_load;
  localparam int LAP_PORT = 0;

  int probe_flow;
  dl_message probes[$];
  longint probe_bf = -1;  // first BF of the latest probe
  longint loaded_from;  // first BF with load messages playing
  int boundaries;
  int boundaries_wanted = 3;

  function new(dl_base_test test);
    super.new(test, DL_SWEPT_FULL);
    switched_port = -1;
  endfunction

  // CONFIGURATION
  // Flows 0 to count - 2 carry the load and flow count - 1 the probes. With
  // wide slots every ring is 40 page slots, otherwise 33 with M drawn per
  // flow when spread is set.
  function void configure_lap(int count, bit wide, bit spread);
    test.set_eth();
    test.set_port(LAP_PORT, 9, longint'(draw.range(0, RF_CYCLES - 1)));
    for (int f = 0; f < count; f++) begin
      int bytes = wide ? 640 : (spread ? int'(draw.range(513, 528)) : 528);
      if (f < count - 1) begin
        add_flow(f, LAP_PORT, 8, 1, 4, bytes);
      end else begin
        test.set_flow(f, LAP_PORT, 8, 1, 4, bytes);
        test.add_entry(LAP_PORT, f);
      end
    end
    probe_flow = count - 1;
    lead_min = 122;
    lead_max = 129;
    frame_least = 7;
    frame_most = 7;
    shared_lead = 1'b1;

    hfh_log::info($sformatf("port %0d option 9, TX_OFFSET %0d, %0d flows, probes on flow %0d",
                            LAP_PORT, env.cfg.port[LAP_PORT].tx_offset, count, probe_flow));
    for (int f = 0; f < count; f++) begin
      hfh_dl_flow_cfg_t flow = env.cfg.dl_flow[f];
      if (f < 2 || f >= count - 2)
        hfh_log::info($sformatf("flow %0d: %0d-byte slots, map %0d + %0d", f, flow.slot_bytes,
                                flow.map_base, flow.map_size));
    end
  endfunction

  // PROBES
  // Once P is sure to be T + 3 in BF T, the probe flow gets the last slot
  // whose last byte lies below the early limit from P - 4. Such a message is
  // accepted whenever F trails P by 3 BFs at most, because P only moves on
  // before its check.
  function longint last_inside(longint limit, longint play);
    int n = dl.model.flows[probe_flow].n();
    longint a = ((play + n - 1) / n) * n;
    longint found = -1;
    while (last_byte(probe_flow, a) < limit) begin
      found = a;
      a += n;
    end
    return found;
  endfunction

  task automatic probe_loop();
    dl_flow_setup setup = dl.model.flows[probe_flow];
    longint bf = dl.time_base.port_bf_at(LAP_PORT, now());
    loaded_from = bf + lead_max + setup.n();
    while (sending) begin
      longint play;
      longint limit;
      longint a;
      bf++;
      env.wait_until(dl.time_base.port_start(LAP_PORT, bf) + dl.model.begin_cycles + 1);
      if (!sending) break;
      if (dl_abs_x(bf) == 0 && bf >= loaded_from) begin
        boundaries++;
        hfh_log::info($sformatf("port %0d hyperframe boundary %0d under load, BF %0d/%0d/%0d in cycle %0d",
                                LAP_PORT, boundaries, dl_abs_rfn(bf), dl_abs_z(bf), dl_abs_x(bf),
                                dl.time_base.port_start(LAP_PORT, bf)));
      end

      play = bf + 3;
      limit = dl.model.early_limit(setup, play - 4);
      a = last_inside(limit, play);
      if (a > probe_bf) begin
        dl_message made[$];
        made.push_back(probe_message(probe_flow, a));
        dl.driver.push(test.frame_of(made, now()));
        probes.push_back(made[0]);
        probe_bf = a;
        if (probes.size() <= 2 || dl_abs_x(a) >= 240)
          hfh_log::info($sformatf("probe %0d at P+%0d (BF %0d/%0d/%0d): last byte %0d, limit %0d from P-4",
                                  probes.size() - 1, a - play, dl_abs_rfn(a), dl_abs_z(a),
                                  dl_abs_x(a), last_byte(probe_flow, a), limit));
      end
    end
  endtask

  task automatic start_probes();
    fork
      probe_loop();
    join_none
  endtask

  // Every probe is accepted and plays
  function void check_lap_probes();
    int played = 0;
    foreach (probes[i]) begin
      if (probes[i].mask == (dl_mask_t'(1) << DL_ACCEPTED) && probes[i].played) played++;
      else
        dl.model.error($sformatf("probe %s below the limit from P-4 judged %s%s",
                                 probes[i].describe(), dl_outcome_names(probes[i].mask),
                                 probes[i].played ? "" : ", not played"));
    end
    if (probes.size() == 0) dl.model.error("no probe was sent");
    if (boundaries < boundaries_wanted)
      dl.model.error($sformatf("%0d hyperframe boundaries under load, %0d wanted", boundaries,
                               boundaries_wanted));
    hfh_log::metric("dl_swept_lap_probes", $sformatf("%0d", probes.size()));
    hfh_log::info($sformatf("probes: %0d sent, %0d accepted and played, %0d hyperframe boundaries under load",
                            probes.size(), played, boundaries));
  endfunction
endclass

// The load runs through three hyperframe boundaries of the port after its
// messages begin to play. The random variant draws the flow count, the slot
// sizes, the port's phase and the delay from reset to the configuration.
class dl_swept_lap_test extends dl_base_test;
  dl_swept_lap_load load;
  bit random_setup;

  function new(hfh_env env, string name, bit random_setup);
    super.new(env, name);
    this.random_setup = random_setup;
    load = new(this);
    env.cycle_limit = 200_000;
  endfunction

  virtual task body();
    if (random_setup) begin
      bit wide = load.draw.chance(25);
      load.configure_lap(wide ? 51 : int'(load.draw.range(52, 62)), wide, 1'b1);
      env.wait_cycles(load.draw.range(0, 2 * BF_CYCLES));
    end else begin
      load.configure_lap(62, 1'b0, 1'b0);
    end
    dl.driver.line_rate = 1'b1;
    start();
    load.start_traffic();
    load.start_probes();
    load.start_sampling();

    while (load.boundaries < load.boundaries_wanted) run_bfs(1);
    run_bfs(8);
    load.stop_traffic();
    load.drain();
    load.report(name);
  endtask

  virtual task final_checks();
    load.check_played(-1);
    load.check_lap_probes();
    super.final_checks();
  endtask
endclass
