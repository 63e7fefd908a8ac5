class dl_frame;
  int id;
  bit [47:0] destination;
  bit [47:0] source = 48'h02_00_00_00_00_99;
  bit vlan;
  bit [15:0] vlan_tci;
  bit [15:0] ethertype;
  dl_message messages[$];

  // Faults
  bit bad;  // tuser on the last beat
  bit cut;  // a reset fell inside the frame, which is then discarded
  bit filtered;  // set by the test when a header field does not match
  int overrun_index = -1;  // this message's payload size runs past the end
  int overrun_bytes = 1;  // by so many bytes
  int overrun_size;  // payload size field written into that message
  int overrun_field = -1;  // that field instead, when set
  int extra_pad;  // zero bytes after the last message beyond the minimum

  // Timing
  longint due_cycle;  // earliest cycle for the first beat
  bit queued;  // other frames may still sit in the ingress FIFO
  longint first_cycle = -1;
  longint last_cycle = -1;

  byte unsigned bytes[$];
  int data_field;

  function new(int id);
    this.id = id;
  endfunction

  function void add(dl_message message);
    message.frame_id = id;
    message.index = messages.size();
    messages.push_back(message);
  endfunction

  function void build();
    byte unsigned field[$];
    bytes.delete();
    for (int i = 5; i >= 0; i--) bytes.push_back(destination[8*i+:8]);
    for (int i = 5; i >= 0; i--) bytes.push_back(source[8*i+:8]);
    if (vlan) begin
      bytes.push_back(8'h81);
      bytes.push_back(8'h00);
      bytes.push_back(vlan_tci[15:8]);
      bytes.push_back(vlan_tci[7:0]);
    end
    bytes.push_back(ethertype[15:8]);
    bytes.push_back(ethertype[7:0]);

    // Messages on 4-byte boundaries
    foreach (messages[i]) begin
      bit last = (i == messages.size() - 1);
      while (field.size() % 4 != 0) field.push_back(8'h00);
      messages[i].offset = field.size();
      messages[i].append(field, !last);
    end
    repeat (extra_pad) field.push_back(8'h00);
    while (field.size() < hfh_pkg::MIN_DATA_FIELD) field.push_back(8'h00);
    data_field = field.size();

    // Payload size past the frame end
    if (overrun_index >= 0) begin
      int offset = messages[overrun_index].offset;
      overrun_size = (overrun_field >= 0) ? overrun_field :
          data_field - offset - 4 + overrun_bytes;
      field[offset+2] = byte'(overrun_size >> 8);
      field[offset+3] = byte'(overrun_size);
    end
    foreach (field[i]) bytes.push_back(field[i]);
  endfunction

  function int beats();
    return (bytes.size() + 31) / 32;
  endfunction

  function void beat(int index, output bit [255:0] data, output bit [31:0] keep,
                     output bit last);
    data = '0;
    keep = '0;
    for (int i = 0; i < 32; i++) begin
      if (32 * index + i < bytes.size()) begin
        data[8*i+:8] = bytes[32*index+i];
        keep[i] = 1'b1;
      end
    end
    last = (index == beats() - 1);
  endfunction
endclass
