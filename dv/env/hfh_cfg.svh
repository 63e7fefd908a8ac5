// One copy of a container table, entries per port in table order
class hfh_table;
  bit               packed_port[NUM_PORTS];
  hfh_table_entry_t entries[NUM_PORTS][$];

  function void clear();
    foreach (entries[p]) entries[p].delete();
    foreach (packed_port[p]) packed_port[p] = 1'b0;
  endfunction

  function void add(int unsigned port, int unsigned flow, int unsigned offset = 0);
    hfh_table_entry_t entry;
    entry.flow = FLOW_W'(flow);
    entry.offset = IQ_BIT_W'(offset);
    entries[port].push_back(entry);
  endfunction

  function int unsigned count();
    int unsigned total;
    total = 0;
    foreach (entries[p]) total += entries[p].size();
    return total;
  endfunction

  function hfh_table copy();
    hfh_table other;
    other = new();
    other.packed_port = packed_port;
    foreach (entries[p]) other.entries[p] = entries[p];
    return other;
  endfunction
endclass

// Configuration as software wrote it, kept next to the register writes
class hfh_cfg;
  hfh_eth_cfg_t     eth;
  hfh_port_cfg_t    port[NUM_PORTS];
  hfh_ul_flow_cfg_t ul_flow[NUM_FLOWS];
  hfh_dl_flow_cfg_t dl_flow[NUM_FLOWS];
  longint unsigned  ul_flow_enabled_at[NUM_FLOWS];
  longint unsigned  port_enabled_at[NUM_PORTS];
  hfh_table         ul_table[2];
  hfh_table         dl_table[2];

  function new();
    foreach (ul_table[i]) ul_table[i] = new();
    foreach (dl_table[i]) dl_table[i] = new();
    set_defaults();
  endfunction

  // Reset values of the register map
  function void set_defaults();
    eth = '0;
    eth.ethertype = 16'hAEFE;
    eth.revision = 4'd1;
    eth.type_iq = 8'h80;
    eth.type_cw = 8'h81;
    eth.max_data_field = FRAME_LEN_W'(1500);
    foreach (port[p]) port[p] = '0;
    foreach (ul_flow[f]) ul_flow[f] = '0;
    foreach (dl_flow[f]) dl_flow[f] = '0;
    foreach (ul_table[i]) ul_table[i].clear();
    foreach (dl_table[i]) dl_table[i].clear();
  endfunction

  function int unsigned ul_n(int unsigned flow);
    return 1 << ul_flow[flow].n_log2;
  endfunction

  function int unsigned ul_container_bits(int unsigned flow);
    return 2 * ul_flow[flow].width * ul_flow[flow].samples;
  endfunction

  function int unsigned ul_data_bytes(int unsigned flow);
    return (ul_container_bits(flow) * ul_n(flow) + 7) / 8;
  endfunction

  function int unsigned eth_header_bytes();
    return eth.vlan_enable ? 18 : 14;
  endfunction

  // Offset of a flow in a table copy on a port, -1 when it has no entry
  function int ul_offset(int unsigned copy, int unsigned port_index, int unsigned flow);
    int unsigned position;
    position = 0;
    foreach (ul_table[copy].entries[port_index][i]) begin
      hfh_table_entry_t entry;
      entry = ul_table[copy].entries[port_index][i];
      if (ul_table[copy].packed_port[port_index]) begin
        if (entry.flow == flow) return position;
        position += ul_container_bits(entry.flow);
      end else if (entry.flow == flow) begin
        return entry.offset;
      end
    end
    return -1;
  endfunction
endclass
