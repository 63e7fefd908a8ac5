// Ethernet header checks and realignment of the data field to lane 0.
module hfh_rx_parser_frame
  import hfh_pkg::*;
  import hfh_rx_parser_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         regs_dl_clear,
    // verilator lint_off UNUSEDSIGNAL
    // Only the receive filter fields are used here
    input hfh_eth_cfg_t regs_eth_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input  logic            ig_fc_valid,
    output logic            fc_ig_ready,
    input  hfh_rp_in_beat_t ig_fc_beat,

    output logic                fc_wk_valid,
    input  logic                wk_fc_ready,
    output hfh_rp_beat_t        fc_wk_beat,
    output hfh_rp_frame_flags_t fc_wk_flags   // valid with the last beat
);

  // STATE
  logic                [       AXIS_W-1:0] out_data;
  logic                [     NBYTES_W-1:0] out_nbytes;
  logic                                    out_last;
  logic                                    first;  // next input beat opens a frame
  logic                                    swallow;  // frame is dropped, only its end is passed on
  logic                                    vlan_hdr;
  logic                [       AXIS_W-1:0] held_data;
  logic                                    flush;  // held beat is the tail of the frame
  logic                [     NBYTES_W-1:0] held_nbytes;
  logic                [FRAME_BYTES_W-1:0] frame_bytes;
  hfh_rp_frame_flags_t                     flags;

  // FIRST BEAT CHECKS
  logic                [             47:0] head_mac;
  logic                [             15:0] head_tpid;
  logic                [             11:0] head_vid;
  logic                [             15:0] head_vlan_type;
  logic                                    head_tagged;
  logic                                    head_pass;
  logic                                    head_runt;

  always_comb begin
    for (int unsigned i = 0; i < 6; i++) begin
      head_mac[47-8*i-:8] = ig_fc_beat.data[8*i+:8];
    end
    head_tpid = {ig_fc_beat.data[12*8+:8], ig_fc_beat.data[13*8+:8]};
    head_vid = {ig_fc_beat.data[14*8+:4], ig_fc_beat.data[15*8+:8]};
    head_vlan_type = {ig_fc_beat.data[16*8+:8], ig_fc_beat.data[17*8+:8]};
    head_tagged = (head_tpid == VLAN_TPID);
    head_runt      = ig_fc_beat.last && (ig_fc_beat.nbytes
                     < NBYTES_W'(head_tagged ? ETH_VLAN_HDR_BYTES : ETH_HDR_BYTES));
    head_pass = (head_mac == regs_eth_cfg.local_mac);
    if (regs_eth_cfg.vlan_enable) begin
      head_pass = head_pass && head_tagged && (head_vlan_type == regs_eth_cfg.ethertype)
                  && (!regs_eth_cfg.rx_vlan_check
                      || (head_vid == regs_eth_cfg.vlan_tci[11:0]));
    end else begin
      head_pass = head_pass && !head_tagged && (head_tpid == regs_eth_cfg.ethertype);
    end
  end

  // REALIGNMENT
  logic                     out_free;
  logic                     take;
  logic                     shift_18;
  logic [       AXIS_W-1:0] aligned_data;
  logic [       AXIS_W-1:0] tail_data;
  logic [  FRAME_BYTES_W:0] bytes_sum;
  logic [FRAME_BYTES_W-1:0] bytes_next;
  logic [FRAME_BYTES_W-1:0] header_bytes;
  logic                     over_next;

  assign fc_wk_beat = '{data: out_data, nbytes: out_nbytes, last: out_last};
  assign out_free = !fc_wk_valid || wk_fc_ready;
  assign fc_ig_ready = out_free && !flush;
  assign take = ig_fc_valid && fc_ig_ready;

  assign shift_18 = first ? head_tagged : vlan_hdr;
  assign aligned_data = shift_18
                        ? {ig_fc_beat.data[ETH_VLAN_HDR_BYTES*8-1:0],
                           held_data[AXIS_W-1:ETH_VLAN_HDR_BYTES*8]}
                        : {ig_fc_beat.data[ETH_HDR_BYTES*8-1:0],
                           held_data[AXIS_W-1:ETH_HDR_BYTES*8]};
  assign tail_data = shift_18 ? (held_data >> (ETH_VLAN_HDR_BYTES * 8))
                              : (held_data >> (ETH_HDR_BYTES * 8));

  assign header_bytes = shift_18 ? FRAME_BYTES_W'(ETH_VLAN_HDR_BYTES)
                                 : FRAME_BYTES_W'(ETH_HDR_BYTES);
  assign bytes_sum  = (FRAME_BYTES_W + 1)'(first ? '0 : frame_bytes)
                      + (FRAME_BYTES_W + 1)'(ig_fc_beat.nbytes);
  assign bytes_next = bytes_sum[FRAME_BYTES_W] ? '1 : bytes_sum[FRAME_BYTES_W-1:0];
  assign over_next  = (bytes_next > header_bytes)
                      && ((bytes_next - header_bytes)
                          > FRAME_BYTES_W'(regs_eth_cfg.max_data_field));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first       <= 1'b1;
      swallow     <= 1'b0;
      vlan_hdr    <= 1'b0;
      held_nbytes <= '0;
      flush       <= 1'b0;
      frame_bytes <= '0;
      flags       <= '0;
      fc_wk_valid <= 1'b0;
      fc_wk_flags <= '0;
      out_nbytes  <= '0;
      out_last    <= 1'b0;
    end else if (regs_dl_clear) begin
      first       <= 1'b1;
      swallow     <= 1'b0;
      flush       <= 1'b0;
      frame_bytes <= '0;
      flags       <= '0;
      fc_wk_valid <= 1'b0;
    end else if (out_free) begin
      fc_wk_valid <= 1'b0;

      // Tail of a last beat longer than the header shift
      if (flush) begin
        flush       <= 1'b0;
        first       <= 1'b1;
        fc_wk_valid <= 1'b1;
        out_nbytes  <= held_nbytes - NBYTES_W'(header_bytes);
        out_last    <= 1'b1;
        fc_wk_flags <= flags;

      end else if (take && first) begin
        vlan_hdr <= head_tagged;
        frame_bytes <= bytes_next;
        flags <= '{
            filtered: !head_pass && !head_runt,
            runt: head_runt,
            bad: 1'b0,
            oversize: 1'b0
        };
        swallow <= !head_pass || head_runt;
        if (ig_fc_beat.last) begin
          fc_wk_valid <= 1'b1;
          out_nbytes <= (head_pass && !head_runt)
                               ? ig_fc_beat.nbytes - NBYTES_W'(header_bytes) : '0;
          out_last <= 1'b1;
          fc_wk_flags <= '{
              filtered: !head_pass && !head_runt,
              runt: head_runt,
              bad: ig_fc_beat.user,
              oversize: over_next
          };
        end else begin
          first       <= 1'b0;
          held_nbytes <= ig_fc_beat.nbytes;
        end

      end else if (take) begin
        frame_bytes <= bytes_next;
        if (over_next) begin
          flags.oversize <= 1'b1;
          swallow        <= 1'b1;
        end
        if (swallow || over_next) begin
          if (ig_fc_beat.last) begin
            first <= 1'b1;
            fc_wk_valid <= 1'b1;
            out_nbytes <= '0;
            out_last <= 1'b1;
            fc_wk_flags <= '{
                filtered: flags.filtered,
                runt: flags.runt,
                bad: ig_fc_beat.user,
                oversize: flags.oversize || over_next
            };
          end
        end else begin
          fc_wk_valid <= 1'b1;
          held_nbytes <= ig_fc_beat.nbytes;
          if (ig_fc_beat.last && (ig_fc_beat.nbytes <= NBYTES_W'(header_bytes))) begin
            first       <= 1'b1;
            out_nbytes  <= NBYTES_W'(AXIS_BYTES) - NBYTES_W'(header_bytes) + ig_fc_beat.nbytes;
            out_last    <= 1'b1;
            fc_wk_flags <= '{filtered: 1'b0, runt: 1'b0, bad: ig_fc_beat.user, oversize: 1'b0};
          end else begin
            out_nbytes <= NBYTES_W'(AXIS_BYTES);
            out_last   <= 1'b0;
            if (ig_fc_beat.last) begin
              flush     <= 1'b1;
              flags.bad <= ig_fc_beat.user;
            end
          end
        end
      end
    end
  end

  // Data lanes carry no control state and need no reset
  always_ff @(posedge clk) begin
    if (out_free && flush) begin
      out_data <= tail_data;
    end else if (out_free && take && first) begin
      out_data <= shift_18 ? (ig_fc_beat.data >> (ETH_VLAN_HDR_BYTES * 8))
                                  : (ig_fc_beat.data >> (ETH_HDR_BYTES * 8));
    end else if (out_free && take) begin
      out_data <= aligned_data;
    end
    if (out_free && take) begin
      held_data <= ig_fc_beat.data;
    end
  end

endmodule
