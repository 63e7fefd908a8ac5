// Test-plan cover points of the gateway, bound into hfh_top.
/* verilator lint_off SYNCASYNCNET */
module hfh_top_cover
  import hfh_pkg::*;
#(
    parameter int unsigned RECENT_CYCLES = 16 * BF_CYCLES  // window that counts as traffic
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            rst_n_sync,
    input logic               [  NUM_PORTS-1:0]            pcs_hfh_rx_valid,
    input logic                                            hfh_mac_tx_tvalid,
    input logic                                            mac_hfh_tx_tready,
    input logic               [     AXIS_W-1:0]            hfh_mac_tx_tdata,
    input logic               [AXIS_KEEP_W-1:0]            hfh_mac_tx_tkeep,
    input logic                                            hfh_mac_tx_tlast,
    input logic                                            mac_hfh_rx_tvalid,
    input logic                                            hfh_mac_rx_tready,
    input logic               [     AXIS_W-1:0]            mac_hfh_rx_tdata,
    input logic               [AXIS_KEEP_W-1:0]            mac_hfh_rx_tkeep,
    input logic                                            mac_hfh_rx_tlast,
    input logic                                            mac_hfh_rx_tuser,
    input logic                                            apb_hfh_psel,
    input logic                                            apb_hfh_penable,
    input logic                                            apb_hfh_pwrite,
    input logic               [ APB_ADDR_W-1:0]            apb_hfh_paddr,
    input logic               [ APB_DATA_W-1:0]            apb_hfh_pwdata,
    input logic                                            hfh_apb_pready,
    input logic                                            hfh_apb_pslverr,
    input hfh_eth_cfg_t                                    regs_eth_cfg,
    input hfh_dl_flow_ctl_t   [  NUM_FLOWS-1:0]            regs_dl_flow_ctl,
    input hfh_table_sel_t     [  NUM_PORTS-1:0]            regs_ul_table_sel,
    input hfh_table_sel_t     [  NUM_PORTS-1:0]            regs_dl_table_sel,
    input logic                                            regs_ul_stop,
    input logic                                            regs_dl_clear,
    input hfh_flow_evt_t      [            7:0]            flow_evt,
    input hfh_global_evt_t    [           11:0]            global_evt,
    input hfh_port_time_t     [  NUM_PORTS-1:0]            tim_tx_port_time,
    input logic               [  NUM_PORTS-1:0]            fr_regs_rf_start,
    input logic               [  NUM_PORTS-1:0][RFN_W-1:0] fr_regs_rfn,
    input logic                                            sch_dm_pick_valid,
    input logic                                            dm_sch_pick_ready,
    input hfh_ul_pick_t                                    sch_dm_pick,
    input logic                                            rp_pb_commit_valid,
    input logic                                            pb_rp_commit_ready,
    input hfh_commit_t                                     rp_pb_commit,
    input logic                                            pb_rp_commit_rsp_valid,
    input hfh_commit_result_e                              pb_rp_commit_rsp_result,
    input logic                                            pl_pb_vchk_valid,
    input logic               [     FLOW_W-1:0]            pl_pb_vchk_flow,
    input logic               [ MSG_SLOT_W-1:0]            pl_pb_vchk_slot,
    input hfh_bf_pos_t        [  NUM_PORTS-1:0]            pl_play_pos,
    input logic               [       PAGE_W:0]            pb_regs_free_pages
);

  localparam int unsigned AGE_W = $clog2(RECENT_CYCLES + 1);
  localparam int unsigned POS_W = 18;  // frame byte, wide enough for any payload size
  localparam int unsigned HDR_BYTES = ECPRI_HDR_BYTES + MSG_HDR_BYTES;
  localparam int unsigned STREAM_TX = 0;
  localparam int unsigned STREAM_RX = 1;
  localparam logic [15:0] VLAN_TPID = 16'h8100;
  localparam logic [POS_W-1:0] ETH_HDR = POS_W'(14);
  localparam logic [POS_W-1:0] ETH_VLAN_HDR = POS_W'(18);
  localparam logic [FRAME_LEN_W-1:0] STANDARD_DATA_FIELD = FRAME_LEN_W'(1500);

  // DOWNLINK FLOW VIEW
  typedef struct packed {
    logic                  enable;
    logic [PORT_W-1:0]     port;
    logic [NLOG_W-1:0]     n_log2;
    logic [MSG_BYTE_W-1:0] slot_bytes;
  } cover_flow_t;

  // The slot size lives in the register block's files, so the checker keeps its
  // own copy from the accepted DL_SLOT writes.
  localparam logic [APB_ADDR_W-1:0] DL_FLOW_BASE = APB_ADDR_W'('h2000);

  logic             [NUM_FLOWS-1:0][MSG_BYTE_W-1:0] slot_bytes_q;
  cover_flow_t [NUM_FLOWS-1:0]                 regs_dl_flow_cfg;
  logic                                             slot_write;

  assign slot_write = apb_hfh_psel && apb_hfh_penable && apb_hfh_pwrite && hfh_apb_pready
      && !hfh_apb_pslverr && (apb_hfh_paddr[APB_ADDR_W-1:10] == DL_FLOW_BASE[APB_ADDR_W-1:10])
      && (apb_hfh_paddr[3:0] == 4'h4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bytes_q <= '0;
    end else if (slot_write) begin
      slot_bytes_q[apb_hfh_paddr[4+:FLOW_W]] <= apb_hfh_pwdata[MSG_BYTE_W-1:0];
    end
  end

  always_comb begin
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      regs_dl_flow_cfg[flow].enable     = regs_dl_flow_ctl[flow].enable;
      regs_dl_flow_cfg[flow].port       = regs_dl_flow_ctl[flow].port;
      regs_dl_flow_cfg[flow].n_log2     = regs_dl_flow_ctl[flow].n_log2;
      regs_dl_flow_cfg[flow].slot_bytes = slot_bytes_q[flow];
    end
  end

  // POSITIONS
  function automatic hfh_bf_pos_t next_bf(input hfh_bf_pos_t pos);
    next_bf   = pos;
    next_bf.x = pos.x + 1'b1;
    if (pos.x == '1) begin
      next_bf.z = (pos.z == Z_W'(Z_COUNT - 1)) ? '0 : pos.z + 1'b1;
      if (pos.z == Z_W'(Z_COUNT - 1)) begin
        next_bf.rfn = pos.rfn + 1'b1;
      end
    end
  endfunction

  function automatic hfh_bf_pos_t previous_bf(input hfh_bf_pos_t pos);
    previous_bf   = pos;
    previous_bf.x = pos.x - 1'b1;
    if (pos.x == '0) begin
      previous_bf.z = (pos.z == '0) ? Z_W'(Z_COUNT - 1) : pos.z - 1'b1;
      if (pos.z == '0) begin
        previous_bf.rfn = pos.rfn - 1'b1;
      end
    end
  endfunction

  // Ring bytes of one lap, 256 BFs
  function automatic longint ring_bytes(input cover_flow_t cfg);
    ring_bytes = longint'(RING_BFS >> cfg.n_log2) * longint'(cfg.slot_bytes);
  endfunction

  // Absolute ring byte of a BF's message slot, over 256 radio frames
  function automatic longint ring_byte(input hfh_bf_pos_t pos, input cover_flow_t cfg);
    ring_byte = (longint'(pos.rfn) * Z_COUNT + longint'(pos.z)) * ring_bytes(cfg) +
        longint'(pos.x >> cfg.n_log2) * longint'(cfg.slot_bytes);
  endfunction

  // Start of the page slot holding a position, plus one lap
  function automatic longint early_limit(input hfh_bf_pos_t pos, input cover_flow_t cfg);
    longint slot;
    slot = longint'(pos.x >> cfg.n_log2) * longint'(cfg.slot_bytes);
    early_limit = ring_byte(pos, cfg) - slot + ((slot >> 8) << 8) + ring_bytes(cfg);
  endfunction

  // Signed distance from b to a, modulo 256 radio frames. Both lie within the
  // span plus a few laps, so two folds each way are enough.
  function automatic longint ring_distance(input longint a, input longint b,
                                           input cover_flow_t cfg);
    longint total;
    total = longint'(Z_COUNT) * longint'(1 << RFN_LOW_W) * ring_bytes(cfg);
    ring_distance = a - b;
    for (int unsigned fold = 0; fold < 2; fold++) begin
      if (ring_distance >= (total >>> 1)) ring_distance -= total;
      if (ring_distance < -(total >>> 1)) ring_distance += total;
    end
  endfunction

  // ETHERNET CHAIN WALK
  // Both streams are walked from the common headers alone, so the points below
  // see the frames as sent and do not depend on the parser or the packetizer.
  logic [1:0]                  beat;
  logic [1:0][     AXIS_W-1:0] beat_data;
  logic [1:0][AXIS_KEEP_W-1:0] beat_keep;
  logic [1:0]                  beat_last;
  logic [1:0]                  in_frame;
  logic [1:0]                  frame_end;
  logic [1:0]                  frame_good;
  logic [1:0][      POS_W-1:0] frame_data_field;
  logic [1:0]                  frame_padded;
  logic [1:0][            7:0] frame_msgs;
  logic [1:0]                  frame_overrun;
  logic [1:0]                  frame_late_by_one;
  logic [1:0]                  frame_at_early_limit;
  logic [1:0]                  frame_past_early_limit;
  logic [1:0]                  frame_cw_after_iq;
  logic [1:0]                  frame_cw_full;

  assign beat[STREAM_TX]      = hfh_mac_tx_tvalid && mac_hfh_tx_tready;
  assign beat_data[STREAM_TX] = hfh_mac_tx_tdata;
  assign beat_keep[STREAM_TX] = hfh_mac_tx_tkeep;
  assign beat_last[STREAM_TX] = hfh_mac_tx_tlast;
  assign beat[STREAM_RX]      = mac_hfh_rx_tvalid && hfh_mac_rx_tready;
  assign beat_data[STREAM_RX] = mac_hfh_rx_tdata;
  assign beat_keep[STREAM_RX] = mac_hfh_rx_tkeep;
  assign beat_last[STREAM_RX] = mac_hfh_rx_tlast;

  for (genvar stream = 0; stream < 2; stream++) begin : g_walk
    logic                      in_frame_q;
    logic [    POS_W-1:0]      base_q;
    logic [    POS_W-1:0]      data_start_q;
    logic                      address_ok_q;
    logic                      walking_q;
    logic [    POS_W-1:0]      header_q;
    logic [HDR_BYTES-1:0][7:0] head_q;
    logic [          7:0]      msgs_q;
    logic [    POS_W-1:0]      last_end_q;
    logic                      late_by_one_q;
    logic                      at_early_limit_q;
    logic                      past_early_limit_q;
    logic                      iq_seen_q;
    logic                      cw_after_iq_q;
    logic                      cw_full_q;

    logic                      walking;
    logic [    POS_W-1:0]      base;
    logic [    POS_W-1:0]      data_start;
    logic                      address_ok;
    logic [    POS_W-1:0]      header;
    logic [HDR_BYTES-1:0][7:0] head;
    logic [          7:0]      msgs;
    logic [    POS_W-1:0]      last_end;
    logic                      late_by_one;
    logic                      at_early_limit;
    logic                      past_early_limit;
    logic                      iq_seen;
    logic                      cw_after_iq;
    logic                      cw_full;
    logic [    POS_W-1:0]      frame_bytes;

    always_comb begin
      logic [15:0] tag;
      logic [15:0] ethertype;
      logic [15:0] size;
      logic [POS_W-1:0] position;
      logic [POS_W-1:0] offset;
      cover_flow_t cfg;
      hfh_bf_pos_t first;
      hfh_bf_pos_t play;
      hfh_bf_pos_t trail;
      longint bf_bytes;
      longint last_byte;
      longint margin_in;
      longint margin_out;

      tag        = '0;
      ethertype  = '0;
      size       = '0;
      position   = '0;
      offset     = '0;
      cfg        = '0;
      first      = '0;
      play       = '0;
      trail      = '0;
      bf_bytes   = 0;
      last_byte  = 0;
      margin_in  = 0;
      margin_out = 0;

      // First beat opens the frame
      if (in_frame_q) begin
        base             = base_q;
        data_start       = data_start_q;
        address_ok       = address_ok_q;
        walking          = walking_q;
        header           = header_q;
        head             = head_q;
        msgs             = msgs_q;
        last_end         = last_end_q;
        late_by_one      = late_by_one_q;
        at_early_limit   = at_early_limit_q;
        past_early_limit = past_early_limit_q;
        iq_seen          = iq_seen_q;
        cw_after_iq      = cw_after_iq_q;
        cw_full          = cw_full_q;
      end else begin
        tag = {beat_data[stream][12*8+:8], beat_data[stream][13*8+:8]};
        data_start = (tag == VLAN_TPID) ? ETH_VLAN_HDR : ETH_HDR;
        ethertype      = (tag == VLAN_TPID)
                       ? {beat_data[stream][16*8+:8], beat_data[stream][17*8+:8]} : tag;
        address_ok = ethertype == regs_eth_cfg.ethertype;
        for (int unsigned i = 0; i < 6; i++) begin
          address_ok = address_ok
                     && (beat_data[stream][8*i+:8] == regs_eth_cfg.local_mac[47-8*i-:8]);
        end
        base             = '0;
        walking          = 1'b1;
        header           = data_start;
        head             = '0;
        msgs             = '0;
        last_end         = '0;
        late_by_one      = 1'b0;
        at_early_limit   = 1'b0;
        past_early_limit = 1'b0;
        iq_seen          = 1'b0;
        cw_after_iq      = 1'b0;
        cw_full          = 1'b0;
      end

      // Message headers within the beat
      frame_bytes = base;
      for (int unsigned lane = 0; lane < AXIS_BYTES; lane++) begin
        position = base + POS_W'(lane);
        offset   = position - header;
        if (beat_keep[stream][lane]) begin
          frame_bytes = position + 1'b1;
        end
        if (beat_keep[stream][lane] && walking && (position >= header)
            && (offset < POS_W'(HDR_BYTES))) begin
          head[offset] = beat_data[stream][8*lane+:8];
          size = {head[2], head[3]};
          if (offset == POS_W'(3)) begin
            msgs     = (msgs == '1) ? msgs : msgs + 1'b1;
            last_end = header + POS_W'(ECPRI_HDR_BYTES) + POS_W'(size);
            // A payload size under the message header would put the next header
            // inside this one, so the walk stops there.
            if (size < 16'(MSG_HDR_BYTES)) begin
              walking = 1'b0;
            end
            if (head[1] == regs_eth_cfg.type_iq) begin
              iq_seen = 1'b1;
            end else if (head[1] == regs_eth_cfg.type_cw) begin
              cw_after_iq = cw_after_iq || iq_seen;
              cw_full     = cw_full || (size == 16'(MSG_HDR_BYTES + 63 * CW_WORD_BYTES));
            end
          end

          // Downlink message against the play position of its port. The early
          // outcome is exact only outside the band from the limit at P - 3 to the
          // one at P, widened by one BF each side, so the points sit just outside it.
          if ((stream == STREAM_RX) && (offset == POS_W'(9))) begin
            cfg        = regs_dl_flow_cfg[head[4][FLOW_W-1:0]];
            first.rfn  = head[7];
            first.z    = head[8];
            first.x    = head[9];
            play       = pl_play_pos[cfg.port];
            trail      = previous_bf(previous_bf(previous_bf(play)));
            bf_bytes   = longint'(cfg.slot_bytes >> cfg.n_log2);
            last_byte  = ring_byte(first, cfg) + longint'(size) - MSG_HDR_BYTES - 1;
            margin_in  = ring_distance(early_limit(trail, cfg) - bf_bytes, last_byte, cfg);
            margin_out = ring_distance(last_byte, early_limit(play, cfg) + bf_bytes, cfg);
            if (cfg.enable && (head[1] == regs_eth_cfg.type_iq)) begin
              if (next_bf(first) == play) begin
                late_by_one = 1'b1;
              end
              if ((margin_in > 0) && (margin_in <= longint'(cfg.slot_bytes))) begin
                at_early_limit = 1'b1;
              end
              if ((margin_out >= 0) && (margin_out < longint'(cfg.slot_bytes))) begin
                past_early_limit = 1'b1;
              end
            end
          end

          if (offset == POS_W'(HDR_BYTES - 1)) begin
            if (head[0][0]) begin
              header = data_start + ((header - data_start + POS_W'(ECPRI_HDR_BYTES) + size
                                      + POS_W'(3)) & ~POS_W'(3));
            end else begin
              walking = 1'b0;
            end
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_frame_q         <= 1'b0;
        base_q             <= '0;
        data_start_q       <= '0;
        address_ok_q       <= 1'b0;
        walking_q          <= 1'b0;
        header_q           <= '0;
        head_q             <= '0;
        msgs_q             <= '0;
        last_end_q         <= '0;
        late_by_one_q      <= 1'b0;
        at_early_limit_q   <= 1'b0;
        past_early_limit_q <= 1'b0;
        iq_seen_q          <= 1'b0;
        cw_after_iq_q      <= 1'b0;
        cw_full_q          <= 1'b0;
      end else if (beat[stream]) begin
        in_frame_q         <= !beat_last[stream];
        base_q             <= base + POS_W'(AXIS_BYTES);
        data_start_q       <= data_start;
        address_ok_q       <= address_ok;
        walking_q          <= walking;
        header_q           <= header;
        head_q             <= head;
        msgs_q             <= msgs;
        last_end_q         <= last_end;
        late_by_one_q      <= late_by_one;
        at_early_limit_q   <= at_early_limit;
        past_early_limit_q <= past_early_limit;
        iq_seen_q          <= iq_seen;
        cw_after_iq_q      <= cw_after_iq;
        cw_full_q          <= cw_full;
      end
    end

    // Frame outcome at tlast
    assign in_frame[stream] = in_frame_q;
    assign frame_end[stream] = beat[stream] && beat_last[stream];
    assign frame_data_field[stream] = frame_bytes - data_start;
    assign frame_padded[stream]           = (frame_data_field[stream] == POS_W'(MIN_DATA_FIELD))
                                          && (last_end < frame_bytes);
    assign frame_msgs[stream] = msgs;
    assign frame_overrun[stream] = (msgs != '0) && (last_end > frame_bytes);
    assign frame_late_by_one[stream] = late_by_one;
    assign frame_at_early_limit[stream] = at_early_limit;
    assign frame_past_early_limit[stream] = past_early_limit;
    assign frame_cw_after_iq[stream] = cw_after_iq;
    assign frame_cw_full[stream] = cw_full;
    assign frame_good[stream]             = address_ok
                                          && (frame_data_field[stream]
                                              <= POS_W'(regs_eth_cfg.max_data_field));
  end

  // Received frames count only when address, length and tuser pass
  logic rx_good;

  assign rx_good = frame_end[STREAM_RX] && frame_good[STREAM_RX] && !mac_hfh_rx_tuser;

  // TRAFFIC HISTORY
  logic [NUM_PORTS-1:0][AGE_W-1:0] pick_age;  // cycles since a pick of the port
  logic [NUM_PORTS-1:0][AGE_W-1:0] commit_age;  // cycles since a commit for the port
  logic [    AGE_W-1:0]            rx_age;  // cycles since a received beat
  logic [NUM_PORTS-1:0]            pick_recent;
  logic [NUM_PORTS-1:0]            commit_recent;
  logic                            rx_recent;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_age[port] <= AGE_W'(RECENT_CYCLES);
      end else if (sch_dm_pick_valid && dm_sch_pick_ready
                   && (sch_dm_pick.port == PORT_W'(port))) begin
        pick_age[port] <= '0;
      end else if (pick_recent[port]) begin
        pick_age[port] <= pick_age[port] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_age[port] <= AGE_W'(RECENT_CYCLES);
      end else if (rp_pb_commit_valid && pb_rp_commit_ready
                   && (rp_pb_commit.port == PORT_W'(port))) begin
        commit_age[port] <= '0;
      end else if (commit_recent[port]) begin
        commit_age[port] <= commit_age[port] + 1'b1;
      end
    end

    assign pick_recent[port]   = pick_age[port] < AGE_W'(RECENT_CYCLES);
    assign commit_recent[port] = commit_age[port] < AGE_W'(RECENT_CYCLES);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_age <= AGE_W'(RECENT_CYCLES);
    end else if (beat[STREAM_RX]) begin
      rx_age <= '0;
    end else if (rx_recent) begin
      rx_age <= rx_age + 1'b1;
    end
  end

  assign rx_recent = rx_age < AGE_W'(BF_CYCLES);

  // TABLE SWITCHES AND WRAPS
  logic           [NUM_PORTS-1:0]            ul_active_q;
  logic           [NUM_PORTS-1:0]            dl_active_q;
  logic           [NUM_PORTS-1:0]            rx_frame_zero_q;  // last radio frame start was 0
  hfh_port_time_t [NUM_PORTS-1:0]            tx_time_q;  // at the port's last transmit BF start
  logic           [NUM_PORTS-1:0]            ul_switch_traffic;
  logic           [NUM_PORTS-1:0]            dl_switch_traffic;
  logic           [NUM_PORTS-1:0]            ul_wrap_traffic;
  logic           [NUM_PORTS-1:0]            dl_wrap_traffic;

  // A flow's pick of its last group of radio frame 4,095 (number 255 in the
  // pick, Z = 149) followed by its pick of the first group of radio frame 0.
  // The framer's own 12-bit number must read 0 at the radio frame start in
  // between, which with 255 before it can only be the wrap from 4,095.
  logic pick_iq;
  logic pick_last_group;
  logic pick_first_group;
  logic pick_wrap;
  logic [NUM_FLOWS-1:0] last_group_q;  // flow's latest pick closed radio frame 255 mod 256

  assign pick_iq = sch_dm_pick_valid && dm_sch_pick_ready && !sch_dm_pick.cw;
  assign pick_last_group = (sch_dm_pick.rfn == '1) && (sch_dm_pick.z == Z_W'(Z_COUNT - 1))
      && ((X_W + 1)'(sch_dm_pick.x) + ((X_W + 1)'(1) << sch_dm_pick.n_log2) == (X_W + 1)'(256));
  assign pick_first_group = (sch_dm_pick.rfn == '0) && (sch_dm_pick.z == '0)
      && (sch_dm_pick.x == '0);
  assign pick_wrap = pick_iq && pick_first_group && last_group_q[sch_dm_pick.flow];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_group_q <= '0;
    end else if (pick_iq) begin
      last_group_q[sch_dm_pick.flow] <= pick_last_group;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ul_active_q[port] <= 1'b0;
        dl_active_q[port] <= 1'b0;
      end else begin
        ul_active_q[port] <= regs_ul_table_sel[port].active;
        dl_active_q[port] <= regs_dl_table_sel[port].active;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rx_frame_zero_q[port] <= 1'b0;
      end else if (fr_regs_rf_start[port]) begin
        rx_frame_zero_q[port] <= fr_regs_rfn[port] == '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_time_q[port] <= '0;
      end else if (tim_tx_port_time[port].bf_start) begin
        tx_time_q[port] <= tim_tx_port_time[port];
      end
    end

    assign ul_switch_traffic[port] = (regs_ul_table_sel[port].active != ul_active_q[port])
                                   && pick_recent[port];
    assign dl_switch_traffic[port] = (regs_dl_table_sel[port].active != dl_active_q[port])
                                   && commit_recent[port];
    assign ul_wrap_traffic[port]   = pick_wrap && (sch_dm_pick.port == PORT_W'(port))
                                   && rx_frame_zero_q[port];
    assign dl_wrap_traffic[port]   = tim_tx_port_time[port].bf_start
                                   && (tim_tx_port_time[port].rfn == '0)
                                   && (tim_tx_port_time[port].z == '0)
                                   && (tim_tx_port_time[port].x == '0)
                                   && tx_time_q[port].bf_start
                                   && (tx_time_q[port].rfn == '1)
                                   && (tx_time_q[port].z == Z_W'(Z_COUNT - 1))
                                   && (tx_time_q[port].x == '1) && commit_recent[port];
  end

  // SEQUENCE WINDOW RUNS
  // Window failures in a row per flow, ended by an accepted message
  logic [NUM_FLOWS-1:0][1:0] window_run;
  logic                      window_restart;

  assign window_restart = flow_evt[5].valid && (flow_evt[5].id == CNT_DL_ACCEPTED)
                        && (window_run[flow_evt[5].flow] == 2'd3);

  for (genvar flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin : g_flow
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_run[flow_index] <= '0;
      end else if (regs_dl_clear) begin
        window_run[flow_index] <= '0;
      end else if (flow_evt[4].valid && (flow_evt[4].id == CNT_DL_SEQUENCE)
                   && (flow_evt[4].flow == FLOW_W'(flow_index))) begin
        window_run[flow_index] <= (window_run[flow_index] == 2'd3) ? 2'd3
                                : window_run[flow_index] + 2'd1;
      end else if (flow_evt[5].valid && (flow_evt[5].id == CNT_DL_ACCEPTED)
                   && (flow_evt[5].flow == FLOW_W'(flow_index))) begin
        window_run[flow_index] <= '0;
      end
    end
  end

  // CPRI RECEIVE FAULTS
  logic [NUM_PORTS-1:0] sync_loss;
  logic [NUM_PORTS-1:0] discontinuity;
  logic [NUM_PORTS-1:0] ul_overrun;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_fault
    localparam hfh_global_cnt_e SYNC_LOSS = hfh_global_cnt_e'(7'(GCNT_PORT0_SYNC_LOSS) + 7'(port));
    localparam hfh_global_cnt_e SEQUENCE = hfh_global_cnt_e'(7'(GCNT_PORT0_SEQUENCE) + 7'(port));
    localparam hfh_global_cnt_e OVERRUN = hfh_global_cnt_e'(7'(GCNT_PORT0_UL_OVERRUN) + 7'(port));

    assign sync_loss[port]     = global_evt[port].valid && (global_evt[port].id == SYNC_LOSS);
    assign discontinuity[port] = global_evt[port].valid && (global_evt[port].id == SEQUENCE);
    assign ul_overrun[port]    = global_evt[port].valid && (global_evt[port].id == OVERRUN);
  end

  // UPLINK POINTS
  cp_ul_min_frame :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    frame_end[STREAM_TX] && frame_padded[STREAM_TX]);

  cp_ul_frame_64_msgs :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    frame_end[STREAM_TX] && (frame_msgs[STREAM_TX] == 8'(MAX_MSGS_PER_FRAME)));

  cp_ul_jumbo_frame :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    frame_end[STREAM_TX] && (frame_data_field[STREAM_TX] > POS_W'(STANDARD_DATA_FIELD)));

  cp_ul_tready_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    in_frame[STREAM_TX] && hfh_mac_tx_tvalid && !mac_hfh_tx_tready);

  cp_ul_deadline :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    flow_evt[1].valid && (flow_evt[1].id == CNT_UL_DEADLINE));

  cp_ul_dropped :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    flow_evt[0].valid && (flow_evt[0].id == CNT_UL_DROPPED));

  cp_ul_ring_overrun :
  cover property (@(posedge clk) disable iff (!rst_n_sync) ul_overrun != '0);

  cp_ul_table_switch_traffic :
  cover property (@(posedge clk) disable iff (!rst_n_sync) ul_switch_traffic != '0);

  cp_ul_rfn_wrap :
  cover property (@(posedge clk) disable iff (!rst_n_sync) ul_wrap_traffic != '0);

  // DOWNLINK POINTS
  cp_dl_chain_overrun_mid :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    rx_good && frame_overrun[STREAM_RX] && (frame_msgs[STREAM_RX] >= 8'd2));

  cp_dl_frame_64_msgs :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    rx_good && !frame_overrun[STREAM_RX]
    && (frame_msgs[STREAM_RX] == 8'(MAX_MSGS_PER_FRAME)));

  cp_dl_excess_msgs :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    rx_good && (frame_msgs[STREAM_RX] > 8'(MAX_MSGS_PER_FRAME)));

  cp_dl_jumbo_frame :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    rx_good && (frame_data_field[STREAM_RX] > POS_W'(STANDARD_DATA_FIELD)));

  cp_dl_late_by_one :
  cover property (@(posedge clk) disable iff (!rst_n_sync) rx_good && frame_late_by_one[STREAM_RX]);

  cp_dl_at_early_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    rx_good && frame_at_early_limit[STREAM_RX]);

  cp_dl_past_early_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    rx_good && frame_past_early_limit[STREAM_RX]);

  cp_dl_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    (flow_evt[4].valid && (flow_evt[4].id == CNT_DL_DUPLICATE))
    || (flow_evt[5].valid && (flow_evt[5].id == CNT_DL_DUPLICATE)));

  cp_dl_window_restart :
  cover property (@(posedge clk) disable iff (!rst_n_sync) window_restart);

  cp_dl_lost :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    flow_evt[6].valid && (flow_evt[6].id == CNT_DL_LOST));

  cp_dl_renumber_lost :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    flow_evt[3].valid && (flow_evt[3].id == CNT_DL_LOST));

  cp_dl_pool_empty_burst :
  cover property (@(posedge clk) disable iff (!rst_n_sync) (pb_regs_free_pages == '0) && rx_recent);

  cp_dl_commit_late :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    pb_rp_commit_rsp_valid && (pb_rp_commit_rsp_result == COMMIT_LATE));

  cp_dl_commit_meets_playout :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    rp_pb_commit_valid && pl_pb_vchk_valid && (rp_pb_commit.flow == pl_pb_vchk_flow)
    && (rp_pb_commit.slot == pl_pb_vchk_slot));

  cp_dl_table_switch_traffic :
  cover property (@(posedge clk) disable iff (!rst_n_sync) dl_switch_traffic != '0);

  cp_dl_rfn_wrap :
  cover property (@(posedge clk) disable iff (!rst_n_sync) dl_wrap_traffic != '0);

  // TIMING AND CPRI POINTS
  cp_timing_resync :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    global_evt[4].valid && (global_evt[4].id == GCNT_TIMING_RESYNC));

  cp_port0_sync_loss :
  cover property (@(posedge clk) disable iff (!rst_n_sync) sync_loss[0]);

  cp_port1_sync_loss :
  cover property (@(posedge clk) disable iff (!rst_n_sync) sync_loss[1]);

  cp_port2_sync_loss :
  cover property (@(posedge clk) disable iff (!rst_n_sync) sync_loss[2]);

  cp_port3_sync_loss :
  cover property (@(posedge clk) disable iff (!rst_n_sync) sync_loss[3]);

  cp_port0_discontinuity :
  cover property (@(posedge clk) disable iff (!rst_n_sync) discontinuity[0]);

  cp_port1_discontinuity :
  cover property (@(posedge clk) disable iff (!rst_n_sync) discontinuity[1]);

  cp_port2_discontinuity :
  cover property (@(posedge clk) disable iff (!rst_n_sync) discontinuity[2]);

  cp_port3_discontinuity :
  cover property (@(posedge clk) disable iff (!rst_n_sync) discontinuity[3]);

  // CONTROL-WORD TUNNEL
  // Control-word counter ids are 32 + 16p + c, so bits 3:0 give the kind
  logic [NUM_CW_CNT-1:0] cw_event;

  always_comb begin
    cw_event = '0;
    for (int unsigned source = 8; source < 12; source++) begin
      if (global_evt[source].valid && (7'(global_evt[source].id) >= 7'(GCNT_CW_BASE))) begin
        for (int unsigned kind = 0; kind < NUM_CW_CNT; kind++) begin
          if (global_evt[source].id[3:0] == 4'(kind)) begin
            cw_event[kind] = 1'b1;
          end
        end
      end
    end
  end

  cp_cw_ul_concat :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    frame_end[STREAM_TX] && frame_cw_after_iq[STREAM_TX]);

  cp_cw_ul_full_word :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    frame_end[STREAM_TX] && frame_cw_full[STREAM_TX]);

  cp_cw_ul_dropped :
  cover property (@(posedge clk) disable iff (!rst_n_sync) cw_event[CW_CNT_DROPPED]);

  cp_cw_dl_accepted :
  cover property (@(posedge clk) disable iff (!rst_n_sync) cw_event[CW_CNT_ACCEPTED]);

  cp_cw_dl_late :
  cover property (@(posedge clk) disable iff (!rst_n_sync) cw_event[CW_CNT_LATE]);

  cp_cw_dl_early :
  cover property (@(posedge clk) disable iff (!rst_n_sync) cw_event[CW_CNT_EARLY]);

  cp_cw_dl_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n_sync) cw_event[CW_CNT_DUPLICATE]);

  cp_cw_dl_format :
  cover property (@(posedge clk) disable iff (!rst_n_sync) cw_event[CW_CNT_FORMAT]);

  cp_cw_dl_lost :
  cover property (@(posedge clk) disable iff (!rst_n_sync) cw_event[CW_CNT_LOST]);

  // RESET POINTS
  // The rst_n points sample the port itself, so they carry no disable. The
  // history behind $fell is random at the first clock edge, where the power-on
  // reset is already low, so the fall only counts once an edge has passed. The
  // flag relies on its initial value because no reset can clear it.
  logic traffic;
  /* verilator lint_off PROCASSINIT */
  logic clock_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  assign traffic = (pcs_hfh_rx_valid != '0) || hfh_mac_tx_tvalid || mac_hfh_rx_tvalid;

  always @(posedge clk) begin
    clock_seen <= 1'b1;
  end

  cp_rst_n_traffic :
  cover property (@(posedge clk) clock_seen && $fell(rst_n) && $past(traffic));

  cp_rst_n_first_access :
  cover property (@(posedge clk) $rose(rst_n) && apb_hfh_psel);

  cp_ul_reset_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n_sync) $rose(
      regs_ul_stop
  ) && in_frame[STREAM_TX]);

  cp_ul_reset_first_access :
  cover property (@(posedge clk) disable iff (!rst_n_sync) $fell(
      regs_ul_stop
  ) && (apb_hfh_psel || (pcs_hfh_rx_valid != '0)));

  cp_dl_reset_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n_sync) $rose(
      regs_dl_clear
  ) && in_frame[STREAM_RX]);

  cp_dl_reset_first_access :
  cover property (@(posedge clk) disable iff (!rst_n_sync) $fell(
      regs_dl_clear
  ) && (apb_hfh_psel || mac_hfh_rx_tvalid));

endmodule

bind hfh_top hfh_top_cover u_top_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rst_n_sync             (rst_n_sync),
    .pcs_hfh_rx_valid       (pcs_hfh_rx_valid),
    .hfh_mac_tx_tvalid      (hfh_mac_tx_tvalid),
    .mac_hfh_tx_tready      (mac_hfh_tx_tready),
    .hfh_mac_tx_tdata       (hfh_mac_tx_tdata),
    .hfh_mac_tx_tkeep       (hfh_mac_tx_tkeep),
    .hfh_mac_tx_tlast       (hfh_mac_tx_tlast),
    .mac_hfh_rx_tvalid      (mac_hfh_rx_tvalid),
    .hfh_mac_rx_tready      (hfh_mac_rx_tready),
    .mac_hfh_rx_tdata       (mac_hfh_rx_tdata),
    .mac_hfh_rx_tkeep       (mac_hfh_rx_tkeep),
    .mac_hfh_rx_tlast       (mac_hfh_rx_tlast),
    .mac_hfh_rx_tuser       (mac_hfh_rx_tuser),
    .apb_hfh_psel           (apb_hfh_psel),
    .apb_hfh_penable        (apb_hfh_penable),
    .apb_hfh_pwrite         (apb_hfh_pwrite),
    .apb_hfh_paddr          (apb_hfh_paddr),
    .apb_hfh_pwdata         (apb_hfh_pwdata),
    .hfh_apb_pready         (hfh_apb_pready),
    .hfh_apb_pslverr        (hfh_apb_pslverr),
    .regs_eth_cfg           (regs_eth_cfg),
    .regs_dl_flow_ctl       (regs_dl_flow_ctl),
    .regs_ul_table_sel      (regs_ul_table_sel),
    .regs_dl_table_sel      (regs_dl_table_sel),
    .regs_ul_stop           (regs_ul_stop),
    .regs_dl_clear          (regs_dl_clear),
    .flow_evt               (flow_evt),
    .global_evt             (global_evt),
    .tim_tx_port_time       (tim_tx_port_time),
    .fr_regs_rf_start       (fr_regs_rf_start),
    .fr_regs_rfn            (fr_regs_rfn),
    .sch_dm_pick_valid      (sch_dm_pick_valid),
    .dm_sch_pick_ready      (dm_sch_pick_ready),
    .sch_dm_pick            (sch_dm_pick),
    .rp_pb_commit_valid     (rp_pb_commit_valid),
    .pb_rp_commit_ready     (pb_rp_commit_ready),
    .rp_pb_commit           (rp_pb_commit),
    .pb_rp_commit_rsp_valid (pb_rp_commit_rsp_valid),
    .pb_rp_commit_rsp_result(pb_rp_commit_rsp_result),
    .pl_pb_vchk_valid       (pl_pb_vchk_valid),
    .pl_pb_vchk_flow        (pl_pb_vchk_flow),
    .pl_pb_vchk_slot        (pl_pb_vchk_slot),
    .pl_play_pos            (pl_play_pos),
    .pb_regs_free_pages     (pb_regs_free_pages)
);
