// MAC RECEIVE DRIVER
// Bytes past the frame end and tuser on other beats carry junk on purpose.

tb_frame mac_frames[$];
tb_frame mac_current = null;
int mac_beat = 0;
int frames_sent = 0;
int beats_accepted = 0;  // of the frame being sent
bit mac_abort = 1'b0;

function automatic void drive_beat();
  int size = mac_current.bytes.size();
  bit last = (32 * (mac_beat + 1) >= size);
  tvalid <= 1'b1;
  for (int i = 0; i < AXIS_BYTES; i++) begin
    int index = 32 * mac_beat + i;
    tdata[8*i+:8] <= (index < size) ? mac_current.bytes[index] : 8'($urandom);
    tkeep[i] <= (index < size);
  end
  tlast <= last;
  tuser <= last ? mac_current.bad : 1'($urandom);
endfunction

always @(posedge clk) begin
  if (!rst_n || mac_abort) begin
    tvalid <= 1'b0;
    mac_current = null;
  end else begin
    if (tvalid && tready) begin
      last_activity = cycle;
      mac_beat++;
      beats_accepted++;
      if (tlast) begin
        mac_current = null;
        frames_sent++;
      end
    end
    if (!(tvalid && !tready)) begin
      if (mac_current == null && mac_frames.size() != 0) begin
        mac_current = mac_frames.pop_front();
        mac_beat = 0;
        beats_accepted = 0;
      end
      if (mac_current != null && !chance(gap_pct)) begin
        drive_beat();
      end else begin
        tvalid <= 1'b0;
        tlast <= 1'($urandom);
      end
    end
  end
end

// Build a frame, judge it in the model unless it will be cut by a reset, and queue it
task automatic send(tb_frame fr, bit judge = 1'b1);
  build_frame(fr);
  foreach (fr.msgs[i]) begin
    if (fr.msgs[i].msg_type == int'(eth_cfg.type_cw)) lockstep = 1'b0;
  end
  if (judge) begin
    model_frame(fr.bytes, fr.bad);
  end else begin
    foreach (fr.msgs[i]) begin
      tb_msg m = fr.msgs[i];
      allow_bytes(m.flow, (m.x / flow_n(m.flow)) * flow_cfg[m.flow].slot_bytes, m.data,
                  m.data.size());
    end
  end
  mac_frames.push_back(fr);
endtask

task automatic wait_idle();
  do begin
    @(posedge clk);
  end while (mac_frames.size() != 0 || mac_current != null || (cycle - last_activity) < 300);
endtask
