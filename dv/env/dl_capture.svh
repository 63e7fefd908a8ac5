// Received frames for tshark, with the chain each one should decode to. Frames
// whose chain is broken on purpose or that carry another EtherType stay out.
class dl_capture;
  hfh_pcap_writer pcap;
  int dump;
  int frames;

  function new(string pcap_path, string dump_path);
    pcap = new(pcap_path);
    dump = $fopen(dump_path, "w");
    if (dump == 0) hfh_log::error($sformatf("cannot open %s", dump_path));
  endfunction

  function void frame_done(dl_frame frame);
    hfh_eth_frame record;
    string line;
    if (frame.overrun_index >= 0 || frame.ethertype != 16'hAEFE || dump == 0) return;
    record = new();
    record.index = frame.id;
    record.bad = frame.bad;
    foreach (frame.bytes[i]) record.data.push_back(frame.bytes[i]);
    record.beat_cycle.push_back(longint'(frame.first_cycle));
    pcap.frame_done(record);

    line = $sformatf("{\"frame\": %0d, \"messages\": [", frames);
    foreach (frame.messages[i]) begin
      dl_message message = frame.messages[i];
      line = {line, (i == 0) ? "" : ", ",
              $sformatf("{\"revision\": %0d, \"c\": %0d, \"type\": %0d, \"size\": %0d}",
                        message.revision, i != frame.messages.size() - 1, message.msg_type,
                        message.size_field())};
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
