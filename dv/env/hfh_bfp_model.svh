// Block floating point of compressed flows. Samples are kept as signed I and
// Q integers in time order, and byte strings use the bit order of message data.
class hfh_bfp_model;
  static int unsigned block_samples = 12;
  static int unsigned exponent_blocks[32];  // compressed blocks per exponent

  // round(value / 2^exponent), ties away from zero
  static function longint round_shift(longint value, int unsigned exponent);
    longint magnitude;
    if (exponent == 0) return value;
    magnitude = value < 0 ? -value : value;
    magnitude = (magnitude + (longint'(1) << (exponent - 1))) >>> exponent;
    return value < 0 ? -magnitude : magnitude;
  endfunction

  static function bit fits(longint value, int unsigned bits);
    return value >= -(longint'(1) << (bits - 1)) && value < (longint'(1) << (bits - 1));
  endfunction

  // Smallest exponent at which every I and Q value of the block fits
  static function int unsigned block_exponent(const ref int i_values[$], const ref int q_values[$],
                                              input int unsigned first, input int unsigned count,
                                              input int unsigned mantissa);
    for (int unsigned exponent = 0; exponent < 32; exponent++) begin
      bit all_fit;
      all_fit = 1'b1;
      for (int unsigned s = first; s < first + count; s++)
        if (!fits(round_shift(i_values[s], exponent), mantissa) ||
            !fits(round_shift(q_values[s], exponent), mantissa))
          all_fit = 1'b0;
      if (all_fit) return exponent;
    end
    return 31;
  endfunction

  // Data bytes of a message of the given samples
  static function int unsigned message_bytes(int unsigned samples, int unsigned mantissa);
    int unsigned rest;
    rest = samples % block_samples;
    return (samples / block_samples) * (1 + 3 * mantissa) +
           (rest == 0 ? 0 : 1 + (2 * rest * mantissa + 7) / 8);
  endfunction

  // BIT FIELDS
  static function void put_field(ref byte unsigned data[$], input int unsigned position,
                                 input longint value, input int unsigned bits,
                                 input int unsigned step);
    for (int unsigned j = 0; j < bits; j++) hfh_put_bit(data, position + step * j, value[j]);
  endfunction

  static function longint get_field(const ref byte unsigned data[$], input int unsigned position,
                                    input int unsigned bits, input int unsigned step);
    longint value;
    value = 0;
    for (int unsigned j = 0; j < bits; j++) value[j] = hfh_get_bit(data, position + step * j);
    if (value[bits-1]) value -= longint'(1) << bits;
    return value;
  endfunction

  // CONTAINER STRINGS
  // Sample s of a container string is at bits 2ws to 2ws+2w-1, I and Q interleaved
  static function void unpack(const ref byte unsigned data[$], input int unsigned samples,
                              input int unsigned width, ref int i_values[$], ref int q_values[$]);
    i_values.delete();
    q_values.delete();
    for (int unsigned s = 0; s < samples; s++) begin
      i_values.push_back(int'(get_field(data, 2 * width * s, width, 2)));
      q_values.push_back(int'(get_field(data, 2 * width * s + 1, width, 2)));
    end
  endfunction

  static function void pack(const ref int i_values[$], const ref int q_values[$],
                            input int unsigned width, ref byte unsigned data[$]);
    data.delete();
    repeat ((2 * width * i_values.size() + 7) / 8) data.push_back(8'h00);
    foreach (i_values[s]) begin
      put_field(data, 2 * width * s, i_values[s], width, 2);
      put_field(data, 2 * width * s + 1, q_values[s], width, 2);
    end
  endfunction

  // COMPRESSION
  static function void compress_samples(const ref int i_values[$], const ref int q_values[$],
                                        input int unsigned mantissa, ref byte unsigned data[$]);
    data.delete();
    for (int unsigned first = 0; first < i_values.size(); first += block_samples) begin
      int unsigned count;
      int unsigned exponent;
      byte unsigned block[$];
      count = i_values.size() - first;
      if (count > block_samples) count = block_samples;
      exponent = block_exponent(i_values, q_values, first, count, mantissa);
      exponent_blocks[exponent]++;
      repeat ((2 * mantissa * count + 7) / 8) block.push_back(8'h00);
      for (int unsigned s = 0; s < count; s++) begin
        put_field(block, 2 * mantissa * s, round_shift(i_values[first+s], exponent), mantissa, 2);
        put_field(block, 2 * mantissa * s + 1, round_shift(q_values[first+s], exponent), mantissa,
                  2);
      end
      data.push_back(8'(exponent));
      foreach (block[b]) data.push_back(block[b]);
    end
  endfunction

  // Bits 7:4 of the exponent byte and the padding of a block are ignored
  static function void expand_samples(const ref byte unsigned data[$], input int unsigned samples,
                                      input int unsigned mantissa, input int unsigned width,
                                      ref int i_values[$], ref int q_values[$]);
    int unsigned at;
    i_values.delete();
    q_values.delete();
    at = 0;
    for (int unsigned first = 0; first < samples; first += block_samples) begin
      int unsigned count;
      int unsigned exponent;
      byte unsigned block[$];
      int unsigned block_bytes;
      count = samples - first;
      if (count > block_samples) count = block_samples;
      block_bytes = (2 * mantissa * count + 7) / 8;
      exponent = at < data.size() ? data[at] & 8'h0F : 0;
      for (int unsigned b = 0; b < block_bytes; b++)
        block.push_back(at + 1 + b < data.size() ? data[at+1+b] : 8'h00);
      at += 1 + block_bytes;
      for (int unsigned s = 0; s < count; s++) begin
        i_values.push_back(clamp(get_field(block, 2 * mantissa * s, mantissa, 2) <<< exponent,
                                 width));
        q_values.push_back(clamp(get_field(block, 2 * mantissa * s + 1, mantissa, 2) <<< exponent,
                                 width));
      end
    end
  endfunction

  static function int clamp(longint value, int unsigned width);
    longint high;
    high = (longint'(1) << (width - 1)) - 1;
    if (value > high) return int'(high);
    if (value < -high - 1) return int'(-high - 1);
    return int'(value);
  endfunction

  // Container string of the message's samples to message data
  static function void compress(const ref byte unsigned container[$], input int unsigned samples,
                                input int unsigned width, input int unsigned mantissa,
                                ref byte unsigned data[$]);
    int i_values[$];
    int q_values[$];
    unpack(container, samples, width, i_values, q_values);
    compress_samples(i_values, q_values, mantissa, data);
  endfunction

  // Message data to the container string that plays
  static function void decompress(const ref byte unsigned data[$], input int unsigned samples,
                                  input int unsigned width, input int unsigned mantissa,
                                  ref byte unsigned container[$]);
    int i_values[$];
    int q_values[$];
    expand_samples(data, samples, mantissa, width, i_values, q_values);
    pack(i_values, q_values, width, container);
  endfunction

  // RANDOM MESSAGES
  // Random exponents and mantissas. The first I mantissa of every BF is
  // nonzero so that a played container never looks like a zero fill. With
  // dirty set, bits 7:4 of the exponent bytes are random.
  static function void random_message(hfh_rng rng, int unsigned samples, int unsigned per_bf,
                                      int unsigned width, int unsigned mantissa, bit dirty,
                                      ref byte unsigned data[$]);
    int i_values[$];
    int q_values[$];
    int unsigned usual;
    usual = width > mantissa ? width - mantissa + 1 : 1;
    data.delete();
    for (int unsigned first = 0; first < samples; first += block_samples) begin
      int unsigned count;
      int unsigned exponent;
      byte unsigned block[$];
      count = samples - first;
      if (count > block_samples) count = block_samples;
      exponent = rng.chance(50) ? rng.range(0, 15) : rng.range(0, usual);
      repeat ((2 * mantissa * count + 7) / 8) block.push_back(8'h00);
      for (int unsigned s = 0; s < count; s++) begin
        longint i_value;
        longint q_value;
        i_value = get_random(rng, mantissa);
        q_value = get_random(rng, mantissa);
        if ((first + s) % per_bf == 0 && i_value == 0) i_value = 1;
        put_field(block, 2 * mantissa * s, i_value, mantissa, 2);
        put_field(block, 2 * mantissa * s + 1, q_value, mantissa, 2);
      end
      data.push_back(8'(exponent) | (dirty ? 8'(rng.range(0, 15) << 4) : 8'h00));
      foreach (block[b]) data.push_back(block[b]);
    end
  endfunction

  static function longint get_random(hfh_rng rng, int unsigned bits);
    longint value;
    value = longint'(rng.next() & ((32'd1 << bits) - 1));
    if (value[bits-1]) value -= longint'(1) << bits;
    return value;
  endfunction

  static function string exponent_summary();
    string text;
    text = "";
    foreach (exponent_blocks[e])
      if (exponent_blocks[e] != 0) text = {text, $sformatf(" e%0d:%0d", e, exponent_blocks[e])};
    return text;
  endfunction

  // SELF-CHECK
  // Blocks worked out by hand from the compressed data rules of the interface
  // specification. Returns the number of mismatches.
  static function int unsigned self_check();
    int unsigned errors;
    errors = 0;

    // Rounding, ties away from zero
    errors += check_value("round 3/2", round_shift(3, 1), 2);
    errors += check_value("round -3/2", round_shift(-3, 1), -2);
    errors += check_value("round 5/4", round_shift(5, 2), 1);
    errors += check_value("round -6/4", round_shift(-6, 2), -2);
    errors += check_value("round -5/4", round_shift(-5, 2), -1);

    // Exponents, w = 16 and M = 9
    errors += check_exponent("255 and -256", '{255}, '{-256}, 9, 0);
    errors += check_exponent("256", '{256}, '{0}, 9, 1);
    errors += check_exponent("511 rounds up to 256", '{511}, '{0}, 9, 2);
    errors += check_exponent("-257 rounds to -129", '{-257}, '{0}, 9, 1);
    errors += check_exponent("32767", '{32767}, '{0}, 9, 8);
    errors += check_exponent("-32768", '{0}, '{-32768}, 9, 7);
    errors += check_exponent("zero block", '{0, 0, 0}, '{0, 0, 0}, 9, 0);
    errors += check_exponent("w 20 at M 8", '{524287}, '{-524288}, 8, 13);

    // One-sample blocks, packed bytes
    errors += check_block("w 12 M 8 (300, -5)", '{300}, '{-5}, 12, 8,
                          '{8'h02, 8'hEF, 8'hBA}, '{300}, '{-4});
    errors += check_block("w 12 M 8 (254, -3)", '{254}, '{-3}, 12, 8,
                          '{8'h01, 8'hFD, 8'hBF}, '{254}, '{-4});
    errors += check_block("w 10 M 9 (-256, 255)", '{-256}, '{255}, 10, 9,
                          '{8'h00, 8'hAA, 8'hAA, 8'h01}, '{-256}, '{255});
    errors += check_block("w 16 M 9 (32767, 0) clamps", '{32767}, '{0}, 16, 9,
                          '{8'h08, 8'h00, 8'h40, 8'h00}, '{32767}, '{0});

    // Full block of 12 with the only value in Q of sample 11, then a short block
    begin
      int i_values[$];
      int q_values[$];
      byte unsigned bytes[$];
      repeat (13) begin
        i_values.push_back(0);
        q_values.push_back(0);
      end
      q_values[11] = 511;
      i_values[12] = 3;
      q_values[12] = -1;
      repeat (28) bytes.push_back(8'h00);
      bytes[0] = 8'h02;
      bytes[27] = 8'h20;
      bytes.push_back(8'h00);
      bytes.push_back(8'hAF);
      bytes.push_back(8'hAA);
      bytes.push_back(8'h02);
      errors += check_compress("block of 12 and 1", i_values, q_values, 9, bytes);
      errors += check_value("bytes of 13 samples at M 9", message_bytes(13, 9), 32);
      errors += check_value("bytes of 24 samples at M 16", message_bytes(24, 16), 98);
      errors += check_value("bytes of 5 samples at M 8", message_bytes(5, 8), 11);
    end

    // Receive side: bits 7:4 ignored, clamping at both ends, exponent 15
    errors += check_expand("dirty exponent, w 8 M 8", '{8'hF3, 8'h55, 8'h95}, 8, 8, '{127},
                           '{-128});
    errors += check_expand("exponent 15, w 20 M 16", '{8'h0F, 8'h01, 8'hAA, 8'hAA, 8'hAA}, 20,
                           16, '{32768}, '{-524288});

    // Container strings, exact when M is at least w
    begin
      byte unsigned container[$];
      byte unsigned data[$];
      byte unsigned back[$];
      hfh_rng rng;
      rng = new(7, 500);
      repeat (45) container.push_back(rng.byte_value());
      compress(container, 15, 12, 12, data);
      decompress(data, 15, 12, 12, back);
      foreach (container[b])
        if (back[b] != container[b]) begin
          hfh_log::error($sformatf("bfp self-check: w 12 M 12 byte %0d is %02x, expected %02x", b,
                                   back[b], container[b]));
          errors++;
          break;
        end
      errors += check_value("bytes of w 12 M 12, 15 samples", data.size(), 47);
    end
    if (errors == 0) hfh_log::info("bfp self-check: hand-computed blocks match");
    foreach (exponent_blocks[e]) exponent_blocks[e] = 0;
    return errors;
  endfunction

  static function int unsigned check_value(string what, longint seen, longint expected);
    if (seen == expected) return 0;
    hfh_log::error($sformatf("bfp self-check: %s gives %0d, expected %0d", what, seen, expected));
    return 1;
  endfunction

  static function int unsigned check_exponent(string what, int i_list[], int q_list[],
                                              int unsigned mantissa, int unsigned expected);
    int i_values[$];
    int q_values[$];
    foreach (i_list[s]) i_values.push_back(i_list[s]);
    foreach (q_list[s]) q_values.push_back(q_list[s]);
    return check_value({"exponent of ", what},
                       block_exponent(i_values, q_values, 0, i_values.size(), mantissa), expected);
  endfunction

  static function int unsigned check_compress(string what, const ref int i_values[$],
                                              const ref int q_values[$],
                                              input int unsigned mantissa,
                                              const ref byte unsigned expected[$]);
    byte unsigned data[$];
    compress_samples(i_values, q_values, mantissa, data);
    if (data.size() != expected.size()) begin
      hfh_log::error($sformatf("bfp self-check: %s gives %0d bytes, expected %0d", what,
                               data.size(), expected.size()));
      return 1;
    end
    foreach (data[b])
      if (data[b] != expected[b]) begin
        hfh_log::error($sformatf("bfp self-check: %s byte %0d is %02x, expected %02x", what, b,
                                 data[b], expected[b]));
        return 1;
      end
    return 0;
  endfunction

  static function int unsigned check_samples(string what, const ref int i_values[$],
                                             const ref int q_values[$], input int i_list[],
                                             input int q_list[]);
    if (i_values.size() != i_list.size()) begin
      hfh_log::error($sformatf("bfp self-check: %s gives %0d samples", what, i_values.size()));
      return 1;
    end
    foreach (i_list[s])
      if (i_values[s] != i_list[s] || q_values[s] != q_list[s]) begin
        hfh_log::error($sformatf("bfp self-check: %s sample %0d is (%0d, %0d), expected (%0d, %0d)",
                                 what, s, i_values[s], q_values[s], i_list[s], q_list[s]));
        return 1;
      end
    return 0;
  endfunction

  static function int unsigned check_block(string what, int i_list[], int q_list[],
                                           int unsigned width, int unsigned mantissa,
                                           byte unsigned bytes[], int i_back[], int q_back[]);
    int i_values[$];
    int q_values[$];
    byte unsigned expected[$];
    byte unsigned data[$];
    int unsigned errors;
    foreach (i_list[s]) i_values.push_back(i_list[s]);
    foreach (q_list[s]) q_values.push_back(q_list[s]);
    foreach (bytes[b]) expected.push_back(bytes[b]);
    errors = check_compress(what, i_values, q_values, mantissa, expected);
    compress_samples(i_values, q_values, mantissa, data);
    expand_samples(data, i_values.size(), mantissa, width, i_values, q_values);
    return errors + check_samples({what, " back"}, i_values, q_values, i_back, q_back);
  endfunction

  static function int unsigned check_expand(string what, byte unsigned bytes[], int unsigned width,
                                            int unsigned mantissa, int i_list[], int q_list[]);
    byte unsigned data[$];
    int i_values[$];
    int q_values[$];
    foreach (bytes[b]) data.push_back(bytes[b]);
    expand_samples(data, i_list.size(), mantissa, width, i_values, q_values);
    return check_samples(what, i_values, q_values, i_list, q_list);
  endfunction
endclass
