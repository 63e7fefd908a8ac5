// Compressed formats at the top level. The default build refuses a format
// whose compressed data would be longer than the uncompressed data, and the
// minimal build refuses COMPRESSED outright. A refused write must leave the
// register as it was.
class reg_compressed_refusal_test extends hfh_base_test;
  bit with_compression;
  int unsigned checked;

  function new(hfh_env env, string name, bit with_compression);
    super.new(env, name);
    this.with_compression = with_compression;
  endfunction

  static function int unsigned plain_bytes(int unsigned width, int unsigned samples,
                                           int unsigned n_log2);
    return (2 * width * samples * (1 << n_log2) + 7) / 8;
  endfunction

  static function int unsigned compressed_bytes(int unsigned mantissa, int unsigned samples,
                                                int unsigned n_log2);
    int unsigned total;
    int unsigned rest;
    total = samples * (1 << n_log2);
    rest = total % 12;
    return (total / 12) * (1 + 3 * mantissa) + (rest == 0 ? 0 : 1 + (2 * rest * mantissa + 7) / 8);
  endfunction

  static function bit [31:0] format_word(bit enable, bit compressed, int unsigned port,
                                         int unsigned width, int unsigned samples,
                                         int unsigned n_log2, int unsigned mantissa);
    return (32'(enable) << HFH_FLOW_ENABLE_SHIFT) |
           (32'(compressed) << HFH_FLOW_COMPRESSED_SHIFT) |
           (32'(port) << HFH_FLOW_PORT_SHIFT) | (32'(width) << HFH_FLOW_WIDTH_SHIFT) |
           (32'(n_log2) << HFH_FLOW_N_LOG2_SHIFT) | (32'(samples) << HFH_FLOW_SAMPLES_SHIFT) |
           (32'(mantissa) << HFH_FLOW_MANTISSA_SHIFT);
  endfunction

  // One write to both directions of a flow, then a read back of each
  task automatic try_format(int unsigned flow, int unsigned width, int unsigned samples,
                            int unsigned n_log2, int unsigned mantissa, bit refuse,
                            string why);
    bit [31:0] previous[2];
    bit [31:0] value;
    bit [31:0] word;
    int unsigned address[2];
    address[0] = HFH_UL_FLOW(flow);
    address[1] = HFH_DL_FLOW(flow);
    word = format_word(1'b0, 1'b1, flow % NUM_PORTS, width, samples, n_log2, mantissa);
    foreach (address[i]) begin
      env.regs.read(address[i], previous[i]);
      env.regs.write(address[i], word, refuse);
      env.regs.read(address[i], value);
      value &= ~HFH_FLOW_BUSY_MASK;
      if (refuse && value != (previous[i] & ~HFH_FLOW_BUSY_MASK))
        hfh_log::error($sformatf("%s flow %0d: refused write of %08x changed the register from %08x to %08x (%s)",
                                 i ? "DL" : "UL", flow, word, previous[i], value, why));
      if (!refuse && value != word)
        hfh_log::error($sformatf("%s flow %0d: accepted write of %08x reads back %08x (%s)",
                                 i ? "DL" : "UL", flow, word, value, why));
      checked++;
    end
  endtask

  virtual task body();
    int unsigned flow;
    flow = 0;

    // A known uncompressed format in every flow used, so a refusal shows
    for (int unsigned f = 0; f < 24; f++) begin
      env.regs.write(HFH_UL_FLOW(f), format_word(1'b0, 1'b0, f % NUM_PORTS, 12, 2, 1, 0));
      env.regs.write(HFH_DL_FLOW(f), format_word(1'b0, 1'b0, f % NUM_PORTS, 12, 2, 1, 0));
    end

    if (!with_compression) begin
      // MINIMAL BUILD
      try_format(flow++, 12, 6, 1, 8, 1'b1, "no compression in this build");
      try_format(flow++, 16, 3, 2, 15, 1'b1, "no compression in this build");
      try_format(flow++, 20, 12, 0, 16, 1'b1, "no compression in this build");
      try_format(flow++, 9, 1, 0, 8, 1'b1, "no compression in this build");
    end else begin
      // M = w, full blocks and a short last block
      try_format(flow++, 9, 6, 1, 9, 1'b1, "M = w, 12 samples");
      try_format(flow++, 12, 12, 3, 12, 1'b1, "M = w, 96 samples");
      try_format(flow++, 16, 1, 0, 16, 1'b1, "M = w, one sample");
      try_format(flow++, 13, 5, 2, 13, 1'b1, "M = w, 20 samples");

      // w = 8 is never compressed
      try_format(flow++, 8, 12, 0, 8, 1'b1, "w = 8");
      try_format(flow++, 8, 3, 2, 8, 1'b1, "w = 8");

      // M above w
      try_format(flow++, 9, 6, 1, 16, 1'b1, "M above w");

      // Largest legal load, w = 17 with M = 16, and other full-block cases
      try_format(flow++, 17, 6, 1, 16, 1'b0, "M = w - 1, 12 samples");
      try_format(flow++, 9, 12, 3, 8, 1'b0, "M = w - 1, 96 samples");
      try_format(flow++, 20, 3, 2, 12, 1'b0, "M below w, 12 samples");

      // Short blocks decide by the size formulas
      for (int unsigned width = 9; width <= 20; width += 7)
        for (int unsigned samples = 1; samples <= 7; samples += 3) begin
          int unsigned mantissa;
          bit longer;
          mantissa = width - 1;
          longer = compressed_bytes(mantissa, samples, 0) > plain_bytes(width, samples, 0);
          try_format(flow++, width, samples, 0, mantissa, longer,
                     $sformatf("M = w - 1, %0d samples, %0d against %0d bytes", samples,
                               compressed_bytes(mantissa, samples, 0),
                               plain_bytes(width, samples, 0)));
        end
    end
    hfh_log::info($sformatf("%0d flow register writes checked", checked));
  endtask
endclass
