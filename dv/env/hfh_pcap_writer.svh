// Classic pcap with nanosecond time stamps, link type Ethernet
class hfh_pcap_writer extends hfh_frame_listener;
  int          file;
  string       path;
  int unsigned records;

  function new(string path);
    this.path = path;
    file = $fopen(path, "wb");
    if (file == 0) begin
      hfh_log::error($sformatf("cannot open %s", path));
      return;
    end
    put32(32'hA1B2_3C4D);
    put16(16'd2);
    put16(16'd4);
    put32(0);
    put32(0);
    put32(32'd65535);
    put32(32'd1);
  endfunction

  local function void put8(byte unsigned value);
    $fwrite(file, "%c", value);
  endfunction

  local function void put16(bit [15:0] value);
    put8(value[7:0]);
    put8(value[15:8]);
  endfunction

  local function void put32(bit [31:0] value);
    put16(value[15:0]);
    put16(value[31:16]);
  endfunction

  virtual function void frame_done(hfh_eth_frame frame);
    longint unsigned nanoseconds;
    if (file == 0) return;
    nanoseconds = frame.beat_cycle[0] * 2993 / 1000;
    put32(32'(nanoseconds / 1_000_000_000));
    put32(32'(nanoseconds % 1_000_000_000));
    put32(frame.data.size());
    put32(frame.data.size());
    foreach (frame.data[i]) put8(frame.data[i]);
    records++;
  endfunction

  function void close();
    if (file != 0) $fclose(file);
    file = 0;
  endfunction
endclass
