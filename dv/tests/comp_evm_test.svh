// Round trip through the block: samples from a file enter on CPRI receive
// port 0, the uplink frames come back on the MAC receive port and the samples
// of CPRI transmit port 0 are written out. The file starts with a line of w,
// M (0 for an uncompressed flow), k, log2 N and the sample count.
class comp_evm_test extends comp_base_test;
  comp_tx_capture capture;
  comp_loop       loop;
  int unsigned    option = 5;
  longint         tx_delay_bfs = 48;

  function new(hfh_env env, string name);
    super.new(env, name);
    capture = new(env.vif, 0, env.timing);
    env.add(capture);
    loop = new(dl, env.cfg);
    env.mac_tx.add_listener(loop);
  endfunction

  virtual task comp_body();
    string iq_path;
    string tx_path;
    string rx_path;
    int file;
    int width;
    int mantissa;
    int samples;
    int n_log2;
    int count;
    comp_sample_source source;
    longint unsigned window;
    int unsigned first_x;

    // Samples
    if (!$value$plusargs("IQ_FILE=%s", iq_path)) begin
      hfh_log::error("+IQ_FILE is not given");
      return;
    end
    if (!$value$plusargs("TX_FILE=%s", tx_path)) tx_path = "tx_samples.txt";
    if (!$value$plusargs("RX_FILE=%s", rx_path)) rx_path = "rx_bfs.txt";
    file = $fopen(iq_path, "r");
    if (file == 0 || $fscanf(file, "%d %d %d %d %d", width, mantissa, samples, n_log2, count) != 5)
    begin
      hfh_log::error($sformatf("cannot read %s", iq_path));
      return;
    end
    source = sources[0].add(width, samples, 0);
    source.from_file = 1'b1;
    for (int i = 0; i < count; i++) begin
      int i_value;
      int q_value;
      if ($fscanf(file, "%d %d", i_value, q_value) != 2) begin
        hfh_log::error($sformatf("%s ends after %0d samples", iq_path, i));
        return;
      end
      source.file_i.push_back(i_value);
      source.file_q.push_back(q_value);
    end
    $fclose(file);
    hfh_log::info($sformatf("evm: w %0d M %0d k %0d N %0d, %0d samples", width, mantissa,
                            samples, 1 << n_log2, count));

    // One flow each way, the transmit port a few messages behind the receive port
    ul.setup_eth();
    setup_port(0, option, tx_delay_bfs * BF_CYCLES);
    setup_ul_flow(0, 0, width, samples, n_log2, mantissa);
    ul.setup_table(4'b0000);
    set_dl_flow(0, 0, width, samples, n_log2, mantissa);
    down.add_entry(0, 0);
    start();

    // Receive numbering follows local time. Messages carry the radio frame
    // number only once the framer has decoded BFN at X=192, so the source runs
    // on until then before the file has been sent once.
    first_x = int'((env.cycle - dl.time_base.lock_cycle) / BF_CYCLES) + 2;
    window = longint'(dl.time_base.lock_cycle) + longint'(first_x) * BF_CYCLES;
    sources[0].log_file = $fopen(rx_path, "w");
    sources[0].start(option, window, start_rfn, 8'd0, X_W'(first_x));
    capture.open(tx_path, option, width, samples, 0, tx_delay_bfs * BF_CYCLES);
    ul.run_bfs((count + samples - 1) / samples + 194 - first_x);
    stop_sources();
    ul.run_bfs(int'(tx_delay_bfs) + 2 * (1 << n_log2) + 8);
    ul.stop_and_drain();
    down.finish_traffic();
    capture.close();
    $fclose(sources[0].log_file);
    sources[0].log_file = 0;
    hfh_log::info($sformatf("evm: %0d frames looped with %0d messages, %0d transmit BFs written",
                            loop.frames, loop.messages, capture.bfs));
  endtask
endclass
