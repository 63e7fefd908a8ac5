// TUNNEL SINK
// Control-word messages and ends of frame, as the tunnel receives them and as the
// model predicts them, compared in order at the end.

class tb_tn_item;
  bit           is_frame;
  bit           good;
  bit           dropped;
  bit           header_cut;  // header runs into the last beat of the frame
  int           beats;
  hfh_cw_hdr_t  hdr;
  byte unsigned data[$];
endclass

tb_tn_item tn_expected[$];
tb_tn_item tn_got[$];
tb_tn_item tn_open = null;
int tn_stall_pct = 0;
int tn_beats_seen = 0;
int tn_stalls_seen = 0;

// With tn_pace set, the sink takes beats at the pace of the downlink tunnel: one
// word of tn_word_bytes per cycle, three cycles more for a message header, and
// after an end of frame three cycles plus one per message to commit.
bit tn_pace = 1'b0;
int tn_word_bytes = 16;
int tn_presented = 0;  // cycles the current beat has been offered
int tn_commit_wait = 0;
int tn_frame_msgs = 0;

always @(negedge clk) begin
  if (tn_pace) begin
    int need;
    need = (int'(tn_beat.nbytes) + tn_word_bytes - 1) / tn_word_bytes;
    if (need == 0) need = 1;
    if (tn_beat.first) need += 3;
    tn_ready = tn_valid && (tn_commit_wait == 0 || !tn_beat.first) && (tn_presented + 1 >= need);
  end
end

always @(posedge clk) begin
  if (!tn_pace) begin
    tn_ready <= !chance(tn_stall_pct);
  end else begin
    if (tn_commit_wait > 0) tn_commit_wait--;
    if (tn_valid && tn_ready) begin
      tn_presented = 0;
      if (tn_beat.last) tn_frame_msgs++;
    end else if (tn_valid && (tn_commit_wait == 0 || !tn_beat.first)) begin
      tn_presented++;
    end
    if (tn_frame_valid) begin
      tn_commit_wait = 3 + tn_frame_msgs;
      tn_frame_msgs = 0;
    end
  end
end

always @(posedge clk) begin
  if (!rst_n || dl_clear) begin
    tn_open = null;
  end else begin
    if (tn_valid && !tn_ready) tn_stalls_seen++;
    if (tn_valid && tn_ready) begin
      last_activity = cycle;
      tn_beats_seen++;
      if (tn_beat.first != (tn_open == null)) fail("control-word beat with a wrong first flag");
      if (tn_beat.first) begin
        tn_open = new();
        tn_open.hdr = tn_beat.hdr;
      end
      if (tn_open != null) begin
        tn_open.beats++;
        if (tn_beat.nbytes > 6'(AXIS_BYTES)) fail("control-word beat over 32 bytes");
        if (!tn_beat.last && (tn_beat.nbytes != 6'(AXIS_BYTES))) begin
          fail($sformatf("control-word beat of %0d bytes before the last", tn_beat.nbytes));
        end
        if (tn_beat.dropped && !tn_beat.last) fail("dropped flag before the last beat");
        for (int i = 0; i < int'(tn_beat.nbytes); i++) tn_open.data.push_back(tn_beat.data[8*i+:8]);
        if (tn_beat.last) begin
          tn_open.dropped = tn_beat.dropped;
          tn_got.push_back(tn_open);
          tn_open = null;
        end
      end
    end
    if (tn_frame_valid) begin
      tb_tn_item item;
      item = new();
      last_activity = cycle;
      item.is_frame = 1'b1;
      item.good = tn_frame_good;
      if (tn_open != null) fail("end of frame for the tunnel inside a control-word message");
      tn_got.push_back(item);
    end
    if (trace && tn_frame_valid) $display("[%0d] tn frame good=%0d", cycle, tn_frame_good);
    if (trace && tn_valid && tn_ready) $display("[%0d] tn beat first=%0d last=%0d dropped=%0d n=%0d flow=%0d", cycle, tn_beat.first, tn_beat.last, tn_beat.dropped, tn_beat.nbytes, tn_beat.hdr.flow);
  end
end

// Forwarded messages of one frame, walked over the data field bytes that reach the
// chain walker. A header that starts before the last beat of the data field is read
// even when the field ends inside it, and that message is forwarded as dropped.
function automatic void model_tunnel(byte unsigned d[$], int visible, int last_beat, bit good);
  int off = 0;
  int count = 0;
  bit any = 1'b0;
  forever begin
    int payload;
    int msg_end;
    bit over;
    bit cut;
    cut = (off + 12 > visible);
    if (cut && (off / 32 >= last_beat)) break;
    if (count >= MAX_MSGS_PER_FRAME) break;
    payload = {d[off+2], d[off+3]};
    msg_end = off + 4 + payload;
    over = (msg_end > visible);
    if (((d[off] >> 4) == eth_cfg.revision) && (d[off+1] == eth_cfg.type_cw)
        && (eth_cfg.type_cw != eth_cfg.type_iq)) begin
      tb_tn_item item = new();
      item.hdr = '{
          flow: d[off+4],
          seq: {d[off+5], d[off+6]},
          rfn: d[off+7],
          z: d[off+8],
          x: d[off+9],
          format: d[off+10],
          n_log2: d[off+11],
          payload_size: 16'(payload)
      };
      item.dropped = over || cut;
      item.header_cut = cut;
      if (!item.dropped) begin
        for (int i = off + 12; i < msg_end; i++) item.data.push_back(d[i]);
      end
      tn_expected.push_back(item);
      any = 1'b1;
    end
    if (over || cut) break;
    count++;
    if (d[off][0] == 1'b0) break;
    off = (msg_end + 3) / 4 * 4;
  end
  if (any) begin
    tb_tn_item item = new();
    item.is_frame = 1'b1;
    item.good = good;
    tn_expected.push_back(item);
  end
endfunction

// Data field bytes that reach the walker in a frame over MAX_DATA_FIELD: the beats
// before the one that crosses the limit, less the first, as the header shift holds
// one beat back
function automatic int oversize_visible(int len, int header_len);
  for (int i = 1; 32 * i < len; i++) begin
    int seen = (32 * (i + 1) < len) ? 32 * (i + 1) : len;
    if (seen - header_len > int'(eth_cfg.max_data_field)) return 32 * (i - 1);
  end
  return 0;
endfunction

function automatic string tn_describe(tb_tn_item item);
  if (item.is_frame) return $sformatf("end of frame good=%0d", item.good);
  return $sformatf("message flow %02x seq %0d x %0d payload %0d dropped %0d, %0d data bytes",
                   item.hdr.flow, item.hdr.seq, item.hdr.x, item.hdr.payload_size,
                   item.dropped, item.data.size());
endfunction

function automatic void tunnel_checks();
  if (tn_open != null) fail("control-word message without its last beat");
  if (tn_got.size() != tn_expected.size()) begin
    fail($sformatf("%0d items to the tunnel, expected %0d", tn_got.size(), tn_expected.size()));
  end
  foreach (tn_expected[i]) begin
    tb_tn_item want = tn_expected[i];
    tb_tn_item got;
    bit same;
    if (i >= tn_got.size()) break;
    got = tn_got[i];
    same = (got.is_frame == want.is_frame);
    if (same && want.is_frame) begin
      same = (got.good == want.good);
    end else if (same) begin
      same = (want.header_cut || (got.hdr == want.hdr)) && (got.dropped == want.dropped);
      if (same && !want.dropped) begin
        same = (got.data == want.data);
        if (want.data.size() == 0 && got.beats != 1) same = 0;
      end
    end
    if (!same) begin
      fail($sformatf("tunnel item %0d: got %s, expected %s", i, tn_describe(got),
                     tn_describe(want)));
      break;
    end
  end
  $display("%0d control-word items to the tunnel, %0d beats, %0d cycles held by the tunnel",
           tn_got.size(), tn_beats_seen, tn_stalls_seen);
endfunction
