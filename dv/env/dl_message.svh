class dl_message;
  int id;
  int flow;
  int port;
  int seq;
  longint abs_bf;  // first BF in the port's numbering
  int n_log2;
  int width;
  int samples;
  byte unsigned data[];

  // Header fields as sent, normally those of the flow
  int revision = 1;
  int msg_type = 'h80;
  byte unsigned format_byte;
  int sent_n_log2;
  int payload_size;  // -1 leaves it at 8 plus the data bytes
  bit short_wire;  // only the common header and payload size bytes are sent
  int z_override = -1;
  int x_override = -1;

  // Filled by the frame and the model
  int frame_id = -1;
  int index = -1;
  int offset = -1;  // byte offset in the data field
  longint lead_cycles;
  dl_mask_t mask;
  dl_check_e discard = DL_CHECK_NO;
  dl_check_e discard_lost = DL_CHECK_NO;  // the discard itself counts LOST
  bit pool_maybe;  // may find the pool empty
  bit pool_empty;  // must find the pool empty
  bit restart;  // accepted as the fourth window failure
  bit window_only;  // failed the sequence window and nothing else
  bit played;  // its samples were seen in its first BF
  longint event_from;  // span of cycles in which its counter events are raised
  longint event_to;

  function new(int id);
    this.id = id;
    payload_size = -1;
  endfunction

  function int n();
    return 1 << n_log2;
  endfunction

  function int container_bits();
    return 2 * width * samples;
  endfunction

  function int rfn8();
    return dl_abs_rfn(abs_bf) & 'hff;
  endfunction

  function int z();
    return (z_override >= 0) ? z_override : dl_abs_z(abs_bf);
  endfunction

  function int x();
    return (x_override >= 0) ? x_override : dl_abs_x(abs_bf);
  endfunction

  // Random samples, with bit 0 of every container set so that no container
  // can be mistaken for a zero fill.
  function void fill_random(dl_flow_setup flow_setup, hfh_rng rng);
    int bits;
    width = flow_setup.width;
    samples = flow_setup.samples;
    n_log2 = flow_setup.n_log2;
    sent_n_log2 = n_log2;
    format_byte = flow_setup.format_byte();
    bits = container_bits() * n();

    // A flow without a format still gets a few bytes to send
    if (bits == 0) begin
      data = new[4];
      foreach (data[i]) data[i] = rng.byte_value();
      return;
    end
    data = new[(bits + 7) / 8];
    foreach (data[i]) data[i] = rng.byte_value();
    if (bits % 8 != 0) data[data.size()-1] &= byte'((1 << (bits % 8)) - 1);
    for (int b = 0; b < n(); b++) set_bit(b * container_bits(), 1'b1);
  endfunction

  // Same header, fresh samples
  function dl_message copy(int id, hfh_rng rng, dl_flow_setup flow_setup, bit same_data);
    dl_message other = new(id);
    other.flow = flow;
    other.port = port;
    other.seq = seq;
    other.abs_bf = abs_bf;
    other.revision = revision;
    other.msg_type = msg_type;
    other.fill_random(flow_setup, rng);
    if (same_data) other.data = data;
    return other;
  endfunction

  function bit get_bit(int index);
    return data[index/8][index%8];
  endfunction

  function void set_bit(int index, bit value);
    data[index/8][index%8] = value;
  endfunction

  // Container bits of BF number bf_index within the message
  function void container(int bf_index, ref bit bits[]);
    bits = new[container_bits()];
    foreach (bits[i]) bits[i] = get_bit(bf_index * container_bits() + i);
  endfunction

  function int size_field();
    return (payload_size >= 0) ? payload_size : 8 + data.size();
  endfunction

  function int wire_bytes();
    return short_wire ? 4 + size_field() : 12 + data.size();
  endfunction

  function void append(ref byte unsigned bytes[$], input bit concatenated);
    int size = size_field();
    int start = bytes.size();
    bytes.push_back(byte'((revision << 4) | concatenated));
    bytes.push_back(byte'(msg_type));
    bytes.push_back(byte'(size >> 8));
    bytes.push_back(byte'(size));
    bytes.push_back(byte'(flow & 'h3f));
    bytes.push_back(byte'(seq >> 8));
    bytes.push_back(byte'(seq));
    bytes.push_back(byte'(rfn8()));
    bytes.push_back(byte'(z()));
    bytes.push_back(byte'(x()));
    bytes.push_back(format_byte);
    bytes.push_back(byte'(sent_n_log2));
    foreach (data[i]) bytes.push_back(data[i]);
    if (short_wire) while (bytes.size() > start + wire_bytes()) void'(bytes.pop_back());
  endfunction

  function string describe();
    return $sformatf("msg %0d flow %0d seq %0d bf %0d/%0d/%0d N=%0d", id, flow, seq, rfn8(),
                     dl_abs_z(abs_bf), dl_abs_x(abs_bf), n());
  endfunction
endclass
