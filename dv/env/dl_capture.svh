// Every received frame that was sent whole goes to the capture, with the chain
// that tshark should decode from it
class dl_capture;
  hfh_pcap_writer pcap;
  int dump;
  int frames;

  function new(string pcap_path, string dump_path);
    pcap = new(pcap_path);
    dump = $fopen(dump_path, "w");
    if (dump == 0) hfh_log::error($sformatf("cannot open %s", dump_path));
  endfunction

  // tshark walks by payload size, so a chain is cut at the first message whose
  // size runs past the frame or does not lead to the next header. What it
  // decodes beyond that message is not compared.
  function int broken_at(dl_frame frame);
    if (frame.overrun_index >= 0) return frame.overrun_index;
    foreach (frame.messages[i]) begin
      if (i == frame.messages.size() - 1) break;
      if (4 + frame.messages[i].size_field() != frame.messages[i].wire_bytes()) return i;
    end
    return -1;
  endfunction

  function void frame_done(dl_frame frame);
    hfh_eth_frame record;
    string line;
    int broken;
    int count;
    if (dump == 0) return;
    record = new();
    record.index = frame.id;
    record.bad = frame.bad;
    foreach (frame.bytes[i]) record.data.push_back(frame.bytes[i]);
    record.beat_cycle.push_back(longint'(frame.first_cycle));
    pcap.frame_done(record);

    // Another EtherType carries no eCPRI for tshark
    broken = broken_at(frame);
    count = frame.messages.size();
    if (frame.ethertype != 16'hAEFE) count = 0;
    else if (broken >= 0) count = broken + 1;
    line = $sformatf("{\"frame\": %0d, \"id\": %0d, \"broken\": %0d, \"messages\": [", frames,
                     frame.id, broken >= 0 && count > 0);
    for (int i = 0; i < count; i++) begin
      dl_message message = frame.messages[i];
      int size = message.size_field();
      if (i == frame.overrun_index) size = frame.overrun_size;
      line = {line, (i == 0) ? "" : ", ",
              $sformatf("{\"revision\": %0d, \"c\": %0d, \"type\": %0d, \"size\": %0d}",
                        message.revision, i != frame.messages.size() - 1, message.msg_type, size)};
    end
    $fdisplay(dump, "%s]}", line);
    frames++;
  endfunction

  function void close();
    pcap.close();
    if (dump != 0) $fclose(dump);
    dump = 0;
  endfunction
endclass
