// LOGGING

class hfh_log;
  static int unsigned errors;
  static int unsigned warnings;
  static longint unsigned cycle;
  static int unsigned print_limit = 40;

  static function void error(string text);
    errors++;
    if (errors <= print_limit) $display("[%0d] ERROR %s", cycle, text);
    else if (errors == print_limit + 1) $display("[%0d] further errors are not printed", cycle);
  endfunction

  static function void warning(string text);
    warnings++;
    if (warnings <= print_limit) $display("[%0d] WARNING %s", cycle, text);
  endfunction

  static function void info(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  static function void metric(string name, string value);
    $display("METRIC %s=%s", name, value);
  endfunction
endclass

// RANDOM NUMBERS

// Each model draws from its own xorshift stream so that one model's draws never
// shift another's when a test changes, and randomize() stays out of the bulk path.
class hfh_rng;
  local bit [63:0] state;

  function new(int unsigned seed, int unsigned stream);
    bit [63:0] mix;
    mix = {32'(seed), 32'(stream)} + 64'h9E37_79B9_7F4A_7C15;
    mix = (mix ^ (mix >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mix = (mix ^ (mix >> 27)) * 64'h94D0_49BB_1331_11EB;
    state = mix ^ (mix >> 31);
    if (state == 0) state = 64'h1;
  endfunction

  function bit [31:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  // Inclusive bounds
  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (next() % (high - low + 1));
  endfunction

  function bit chance(int unsigned percent);
    return (next() % 100) < percent;
  endfunction

  function byte unsigned byte_value();
    return 8'(next());
  endfunction
endclass

// BIT STRINGS

typedef byte unsigned hfh_bytes_t[$];

// Bit i of a byte string is bit (i mod 8) of byte i/8
function automatic bit hfh_get_bit(const ref byte unsigned data[$], input int unsigned index);
  return data[index >> 3][index & 7];
endfunction

function automatic void hfh_put_bit(ref byte unsigned data[$], input int unsigned index,
                                    input bit value);
  data[index >> 3][index & 7] = value;
endfunction

function automatic string hfh_hex(const ref byte unsigned data[$], input int unsigned limit);
  string text;
  text = "";
  foreach (data[i]) begin
    if (i >= limit) begin
      text = {text, " ..."};
      break;
    end
    text = {text, $sformatf("%02x", data[i])};
  end
  return text;
endfunction

// SIMULATION COMPONENT

// The environment calls drive() at every falling clock edge and sample() once
// the inputs have settled, so every model sees the values of the next rising edge.
virtual class hfh_component;
  string name;

  function new(string name);
    this.name = name;
  endfunction

  virtual function void drive(longint unsigned cycle);
  endfunction

  virtual function void sample(longint unsigned cycle);
  endfunction

  // rst_n asserted
  virtual function void reset();
  endfunction

  virtual function void report();
  endfunction
endclass
