// REFERENCE MODEL
// Written from the interface specification. It reads every frame from its bytes
// and predicts the counter events, the commits and the ring contents.

localparam int RF_BFS = 38_400;
localparam int POS_SPAN = 256 * RF_BFS;
localparam int HF_SPAN = 256 * 150;

typedef struct {
  int flow;
  int port;
  int slot;
  int rfn;
  int z;
  int x;
} tb_commit_t;

typedef enum int {
  M_OK,
  M_REVISION,
  M_UNKNOWN,
  M_FORMAT,
  M_SEQUENCE,
  M_LATE,
  M_EARLY,
  M_DUPLICATE,
  M_TUNNEL
} tb_status_e;

typedef struct {
  tb_status_e status;
  bit         window_only;
  bit         no_page;
  int         flow;
  int         seq;
  int         data_off;
  int         data_len;
  int         ring_byte;
  tb_commit_t where;
} tb_entry_t;

// Expected and seen counts
int exp_flow_cnt[NUM_FLOW_CNT][NUM_FLOWS];
int exp_global_cnt[NUM_GLOBAL_CNT];
int got_flow_cnt[NUM_FLOW_CNT][NUM_FLOWS];
int got_global_cnt[NUM_GLOBAL_CNT];
tb_commit_t exp_commits[$];
tb_commit_t got_commits[$];
hfh_commit_result_e forced_result[int];  // by commit number
int commits_seen = 0;
int commits_predicted = 0;

// Model state
bit model_valid[int];  // flow * 256 + slot
bit model_known[NUM_FLOWS];
int model_last[NUM_FLOWS];
int model_run[NUM_FLOWS];
bit model_page[int];  // flow * 4096 + page slot
int model_pages = 0;

// Messages whose frame reached the checks while their flow was being flushed.
// Their rows may have been dropped, so they are never committed and count only
// a failed check.
bit model_withheld[int];  // flow << 16 | sequence number

// Final data of accepted messages, and bytes that writes may carry
byte unsigned exp_ring[int];  // flow << 24 | ring byte
bit allow_any[int];
bit [255:0] allow_value[int];

// FLOW HELPERS
function automatic int flow_n(int flow);
  return 1 << flow_cfg[flow].n_log2;
endfunction

function automatic int flow_data_bytes(int flow);
  int w = flow_cfg[flow].width;
  int k = flow_cfg[flow].samples;
  int mantissa = flow_cfg[flow].mantissa;
  int n = flow_n(flow);
  int bytes = 0;
  if (!flow_cfg[flow].compressed) return (2 * w * k * n + 7) / 8;
  // One exponent byte per block of up to 12 samples, then its mantissas
  for (int first = 0; first < k * n; first += 12) begin
    int count = (k * n - first < 12) ? k * n - first : 12;
    bytes += 1 + (2 * count * mantissa + 7) / 8;
  end
  return bytes;
endfunction

function automatic int flow_format(int flow);
  if (flow_cfg[flow].compressed) return 'h80 | int'(flow_cfg[flow].mantissa);
  return int'(flow_cfg[flow].width);
endfunction

function automatic int flow_ring_bytes(int flow);
  return (256 / flow_n(flow)) * flow_cfg[flow].slot_bytes;
endfunction

function automatic void set_flow(int flow, int port, int width, int samples, int n_log2,
                                 int slot_bytes, int window);
  int map_size;
  flow_cfg[flow] = '0;
  flow_cfg[flow].enable = 1'b1;
  flow_cfg[flow].port = PORT_W'(port);
  flow_cfg[flow].width = WIDTH_W'(width);
  flow_cfg[flow].samples = SAMPLES_W'(samples);
  flow_cfg[flow].n_log2 = NLOG_W'(n_log2);
  flow_cfg[flow].slot_bytes = MSG_BYTE_W'(slot_bytes);
  map_size = (flow_ring_bytes(flow) + 255) / 256;
  flow_cfg[flow].map_base = MAP_W'(flow * 32);
  flow_cfg[flow].map_size = MAP_W'(map_size);
  flow_cfg[flow].seq_window = SEQ_W'(window);
endfunction

// POSITIONS
function automatic int wrap_signed(int value, int span);
  int v = value % span;
  if (v < 0) v += span;
  if (v >= span / 2) v -= span;
  return v;
endfunction

function automatic int bf_distance(int rfn, int z, int x, hfh_bf_pos_t pos);
  int a = rfn * RF_BFS + z * 256 + x;
  int b = int'(pos.rfn) * RF_BFS + int'(pos.z) * 256 + int'(pos.x);
  return wrap_signed(a - b, POS_SPAN);
endfunction

// No BF of a port has a number until its numbering starts its first BF, so
// every message of the port's flows is late until then
bit model_unnumbered[NUM_PORTS];

function automatic bit is_late(int flow, int rfn, int z, int x);
  if (model_unnumbered[flow_cfg[flow].port]) return 1'b1;
  return bf_distance(rfn, z, x, play_pos[flow_cfg[flow].port]) < 0;
endfunction

function automatic bit is_early(int flow, int rfn, int z, int x, int length);
  hfh_bf_pos_t swept = swept_pos[flow_cfg[flow].port];
  longint ring = flow_ring_bytes(flow);
  longint m = flow_cfg[flow].slot_bytes;
  int n = flow_n(flow);
  int hf_ahead = wrap_signed((rfn * 150 + z) - (int'(swept.rfn) * 150 + int'(swept.z)), HF_SPAN);
  longint last_byte = longint'(hf_ahead) * ring + longint'(x / n) * m + length - 1;
  longint limit = ((longint'(int'(swept.x) / n) * m) / 256) * 256 + ring;
  return last_byte >= limit;
endfunction

// FRAME BUILDING
class tb_msg;
  int flow;
  int seq;
  int rfn;
  int z;
  int x;
  int revision = 1;
  int msg_type = 'h80;
  int format = -1;
  int n_byte = -1;
  int payload = -1;
  int flow_byte = -1;
  int data_len = -1;
  int concat = -1;
  int sent_bytes = -1;  // bytes put in the frame, header included, when fewer than all
  byte unsigned data[$];

  function new(int flow, int seq, int rfn, int z, int x);
    this.flow = flow;
    this.seq = seq;
    this.rfn = rfn;
    this.z = z;
    this.x = x;
  endfunction
endclass

class tb_frame;
  bit [47:0] destination = 48'h02_00_00_00_00_01;
  bit [47:0] source = 48'h02_00_00_00_00_99;
  bit vlan = 1'b0;
  bit [15:0] tci = 16'h0005;
  bit [15:0] ethertype = 16'hAEFE;
  int extra_pad = 0;
  int cut_to = -1;  // frame length after cutting
  bit bad = 1'b0;
  tb_msg msgs[$];
  byte unsigned bytes[$];
endclass

function automatic void fill_msg(tb_msg m);
  int f = m.flow;
  if (m.format < 0) m.format = flow_format(f);
  if (m.n_byte < 0) m.n_byte = flow_cfg[f].n_log2;
  if (m.data_len < 0) m.data_len = flow_data_bytes(f);
  if (m.flow_byte < 0) m.flow_byte = f;
  if (m.data.size() == 0) begin
    repeat (m.data_len) m.data.push_back(8'($urandom));
  end
  if (m.payload < 0) m.payload = 8 + m.data.size();
endfunction

function automatic void build_frame(tb_frame fr);
  byte unsigned field[$];
  fr.bytes.delete();
  for (int i = 5; i >= 0; i--) fr.bytes.push_back(fr.destination[8*i+:8]);
  for (int i = 5; i >= 0; i--) fr.bytes.push_back(fr.source[8*i+:8]);
  if (fr.vlan) begin
    fr.bytes.push_back(8'h81);
    fr.bytes.push_back(8'h00);
    fr.bytes.push_back(fr.tci[15:8]);
    fr.bytes.push_back(fr.tci[7:0]);
  end
  fr.bytes.push_back(fr.ethertype[15:8]);
  fr.bytes.push_back(fr.ethertype[7:0]);
  foreach (fr.msgs[i]) begin
    tb_msg m = fr.msgs[i];
    int c;
    int start = field.size();
    fill_msg(m);
    c = (m.concat >= 0) ? m.concat : ((i + 1 < fr.msgs.size()) ? 1 : 0);
    field.push_back(8'((m.revision << 4) | c));
    field.push_back(8'(m.msg_type));
    field.push_back(8'(m.payload >> 8));
    field.push_back(8'(m.payload));
    field.push_back(8'(m.flow_byte));
    field.push_back(8'(m.seq >> 8));
    field.push_back(8'(m.seq));
    field.push_back(8'(m.rfn));
    field.push_back(8'(m.z));
    field.push_back(8'(m.x));
    field.push_back(8'(m.format));
    field.push_back(8'(m.n_byte));
    foreach (m.data[j]) field.push_back(m.data[j]);
    if (m.sent_bytes >= 0) begin
      while (field.size() > start + m.sent_bytes) void'(field.pop_back());
    end
    if (c != 0) begin
      while (field.size() % 4 != 0) field.push_back(8'h00);
    end
  end
  repeat (fr.extra_pad) field.push_back(8'h00);
  while (field.size() < MIN_DATA_FIELD) field.push_back(8'h00);
  foreach (field[i]) fr.bytes.push_back(field[i]);
  if (fr.cut_to >= 0) begin
    while (fr.bytes.size() > fr.cut_to) void'(fr.bytes.pop_back());
  end
endfunction

function automatic void expect_global(hfh_global_cnt_e id);
  exp_global_cnt[id]++;
endfunction

function automatic void expect_flow(hfh_flow_cnt_e id, int flow);
  exp_flow_cnt[id][flow]++;
endfunction

function automatic void allow_bytes(int flow, int ring_byte, byte unsigned data[$], int valid_len);
  foreach (data[i]) begin
    int key = (flow << 24) | (ring_byte + i);
    if (!allow_value.exists(key)) allow_value[key] = '0;
    if (i < valid_len) allow_value[key][data[i]] = 1'b1;
    else allow_any[key] = 1'b1;
  end
endfunction

// One frame as the parser must judge it
function automatic void model_frame(byte unsigned b[$], bit bad);
  int len = b.size();
  bit has_tag;
  int hlen;
  bit [47:0] dmac;
  int etype;
  bit filtered;
  int dlen;
  byte unsigned d[$];
  int off;
  int count;
  bit overrun;
  bit excess;
  tb_entry_t list[$];
  bit in_frame[int];
  bit writes_happen;

  has_tag = (len >= 14) && (b[12] == 8'h81) && (b[13] == 8'h00);
  hlen = has_tag ? 18 : 14;
  if (len < hlen) begin
    expect_global(GCNT_RX_RUNT);
    return;
  end
  for (int i = 0; i < 6; i++) dmac[47-8*i-:8] = b[i];
  etype = has_tag ? {b[16], b[17]} : {b[12], b[13]};
  filtered = (dmac != eth_cfg.local_mac) || (etype != int'(eth_cfg.ethertype));
  if (eth_cfg.vlan_enable) begin
    if (!has_tag) filtered = 1'b1;
    else if (eth_cfg.rx_vlan_check && ({b[14][3:0], b[15]} != eth_cfg.vlan_tci[11:0])) filtered = 1'b1;
  end else if (has_tag) begin
    filtered = 1'b1;
  end
  if (filtered) begin
    expect_global(GCNT_RX_FILTERED);
    return;
  end
  dlen = len - hlen;
  for (int i = hlen; i < len; i++) d.push_back(b[i]);
  writes_happen = (dlen <= int'(eth_cfg.max_data_field));
  if (!use_base && writes_happen) begin
    model_tunnel(d, dlen, (dlen - 1) / 32, !bad);
  end else if (!use_base) begin
    int visible = oversize_visible(len, hlen);
    model_tunnel(d, visible, visible / 32, 1'b0);
  end

  // Walk the chain
  off = 0;
  count = 0;
  overrun = 0;
  excess = 0;
  forever begin
    int payload;
    int msg_end;
    int flow;
    int seq;
    int rfn;
    int z;
    int x;
    int n;
    int slot;
    int data_len;
    tb_entry_t e;
    bit window_fail;
    bit late;
    bit early;
    bit dup;
    bit over;
    if (off + 12 > dlen) begin
      overrun = 1;
      break;
    end
    payload = {d[off+2], d[off+3]};
    msg_end = off + 4 + payload;
    over = (msg_end > dlen);
    if (count >= MAX_MSGS_PER_FRAME) begin
      if (over) begin
        overrun = 1;
        break;
      end
      excess = 1;
      count++;
      if (d[off][0] == 1'b0) break;
      off = (msg_end + 3) / 4 * 4;
      continue;
    end
    flow = d[off+4] & 63;
    seq = {d[off+5], d[off+6]};
    rfn = d[off+7];
    z = d[off+8];
    x = d[off+9];
    n = flow_n(flow);
    slot = x / n;
    data_len = payload - 8;
    e.flow = flow;
    e.seq = seq;
    e.where = '{flow: flow, port: flow_cfg[flow].port, slot: slot, rfn: rfn, z: z, x: x};
    e.window_only = 0;
    e.no_page = 0;
    e.data_off = off + 12;
    e.data_len = data_len;
    e.ring_byte = slot * flow_cfg[flow].slot_bytes;
    late = is_late(flow, rfn, z, x);
    early = is_early(flow, rfn, z, x, data_len);
    dup = model_valid.exists(flow * 256 + slot) || in_frame.exists(flow * 256 + slot);
    window_fail = 0;
    if (model_known[flow] && flow_cfg[flow].seq_window != 0) begin
      int seq_dist = wrap_signed(seq - model_last[flow], 65536);
      int w = flow_cfg[flow].seq_window;
      window_fail = !((seq_dist > -w) && (seq_dist <= w));
    end
    if ((d[off] >> 4) != eth_cfg.revision) e.status = M_REVISION;
    else if (!use_base && (d[off+1] == eth_cfg.type_cw) && (eth_cfg.type_cw != eth_cfg.type_iq))
      e.status = M_TUNNEL;
    else if ((d[off+1] != eth_cfg.type_iq) || !flow_cfg[flow].enable) e.status = M_UNKNOWN;
    else if ((d[off+4] >> 6) != 0
             || d[off+10] != flow_format(flow)
             || d[off+11] != flow_cfg[flow].n_log2
             || payload != 8 + flow_data_bytes(flow)
             || (x % n) != 0 || z > 149) e.status = M_FORMAT;
    else if (window_fail) begin
      e.status = M_SEQUENCE;
      e.window_only = !late && !early && !dup;
    end else if (late) e.status = M_LATE;
    else if (early) e.status = M_EARLY;
    else if (dup) e.status = M_DUPLICATE;
    else e.status = M_OK;

    // Written messages take pages in order
    if ((e.status == M_OK) || e.window_only) begin
      int start = slot * flow_cfg[flow].slot_bytes;
      byte unsigned data[$];
      in_frame[flow * 256 + slot] = 1'b1;
      for (int i = 0; i < data_len; i++) data.push_back((off + 12 + i < dlen) ? d[off+12+i] : 8'h00);
      allow_bytes(flow, start, data, over ? dlen - off - 12 : data_len);
      if (writes_happen && !over) begin
        for (int p = start / 256; p <= (start + data_len - 1) / 256; p++) begin
          if (!model_page.exists(flow * 4096 + p)) begin
            if (model_pages < page_limit) begin
              model_page[flow * 4096 + p] = 1'b1;
              model_pages++;
            end else begin
              e.no_page = 1;
            end
          end
        end
      end
    end
    if (over) begin
      overrun = 1;
      break;
    end
    list.push_back(e);
    count++;
    if (d[off][0] == 1'b0) break;
    off = (msg_end + 3) / 4 * 4;
  end

  if (dlen > int'(eth_cfg.max_data_field)) begin
    expect_global(GCNT_RX_OVERSIZE);
    return;
  end
  if (bad) begin
    expect_global(GCNT_RX_BAD_FRAME);
    return;
  end
  if (overrun) expect_global(GCNT_RX_CHAIN_OVERRUN);
  if (excess) expect_global(GCNT_RX_EXCESS_MSG);

  // Commit in order
  foreach (list[i]) begin
    tb_entry_t e = list[i];
    bit restart = 0;
    bit withheld = model_withheld.exists((e.flow << 16) | e.seq);
    model_withheld.delete((e.flow << 16) | e.seq);
    case (e.status)
      M_REVISION: expect_global(GCNT_RX_REVISION);
      M_UNKNOWN: expect_global(GCNT_RX_UNKNOWN);
      M_FORMAT: expect_flow(CNT_DL_FORMAT, e.flow);
      M_LATE: expect_flow(CNT_DL_LATE, e.flow);
      M_EARLY: expect_flow(CNT_DL_EARLY, e.flow);
      M_DUPLICATE: expect_flow(CNT_DL_DUPLICATE, e.flow);
      M_TUNNEL: ;
      M_SEQUENCE: begin
        if (e.window_only && !e.no_page && model_run[e.flow] == 3) begin
          restart = !withheld;
        end else begin
          expect_flow(CNT_DL_SEQUENCE, e.flow);
          if (e.window_only && !e.no_page) model_run[e.flow]++;
        end
      end
      default: begin
        if (e.no_page) expect_global(GCNT_POOL_EXHAUSTED);
      end
    endcase
    if (((e.status == M_OK) && !e.no_page && !withheld) || restart) begin
      hfh_commit_result_e result = COMMIT_ACCEPTED;
      if (forced_result.exists(commits_predicted)) result = forced_result[commits_predicted];
      commits_predicted++;
      exp_commits.push_back(e.where);
      case (result)
        COMMIT_ACCEPTED: begin
          int seq_dist = wrap_signed(e.seq - model_last[e.flow], 65536);
          expect_flow(CNT_DL_ACCEPTED, e.flow);
          model_run[e.flow] = 0;
          model_valid[e.flow * 256 + e.where.slot] = 1'b1;
          for (int j = 0; j < e.data_len; j++) begin
            exp_ring[(e.flow << 24) | (e.ring_byte + j)] = d[e.data_off+j];
          end
          if (restart || !model_known[e.flow] || seq_dist > 0) begin
            model_known[e.flow] = 1'b1;
            model_last[e.flow] = e.seq;
          end
        end
        COMMIT_LATE: expect_flow(CNT_DL_LATE, e.flow);
        COMMIT_DUPLICATE: expect_flow(CNT_DL_DUPLICATE, e.flow);
        default: ;
      endcase
    end
  end
endfunction

function automatic void model_clear();
  model_valid.delete();
  model_page.delete();
  exp_ring.delete();
  model_pages = 0;
  for (int f = 0; f < NUM_FLOWS; f++) begin
    model_known[f] = 0;
    model_run[f] = 0;
  end
endfunction

// A renumbering discards every message stored for the port's enabled flows
function automatic void model_renumber(logic [NUM_PORTS-1:0] ports);
  int keys[$];
  for (int f = 0; f < NUM_FLOWS; f++) begin
    if (!flow_cfg[f].enable || !ports[flow_cfg[f].port]) continue;
    for (int slot = 0; slot < 256; slot++) model_valid.delete(f * 256 + slot);
  end
  foreach (exp_ring[key]) begin
    int f = key >> 24;
    if (flow_cfg[f].enable && ports[flow_cfg[f].port]) keys.push_back(key);
  end
  foreach (keys[i]) exp_ring.delete(keys[i]);
endfunction
