// Ingress FIFO of the downlink receive parser.
module hfh_rx_parser_ingress
  import hfh_pkg::*;
  import hfh_rx_parser_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic regs_dl_clear,
    input logic pb_busy,

    input  logic                   mac_hfh_rx_tvalid,
    output logic                   hfh_mac_rx_tready,
    input  logic [     AXIS_W-1:0] mac_hfh_rx_tdata,
    input  logic [AXIS_KEEP_W-1:0] mac_hfh_rx_tkeep,
    input  logic                   mac_hfh_rx_tlast,
    input  logic                   mac_hfh_rx_tuser,

    output logic            ig_fc_valid,
    input  logic            fc_ig_ready,
    output hfh_rp_in_beat_t ig_fc_beat
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned IN_BEAT_W = $bits(hfh_rp_in_beat_t);

  // INPUT SIDE
  logic                            in_frame;  // a frame has started on the input and not ended
  logic                            drop_frame;  // rest of a frame cut by a downlink reset
  logic                            accept;
  logic                            push;
  logic            [      PTR_W:0] ram_count;
  logic            [    PTR_W-1:0] wr_ptr;
  logic            [    PTR_W-1:0] rd_ptr;
  logic                            rd_req;
  logic                            rd_pending;
  hfh_rp_in_beat_t                 in_beat;
  logic            [IN_BEAT_W-1:0] rd_data;
  logic            [ NBYTES_W-1:0] keep_count;

  always_comb begin
    keep_count = '0;
    for (int unsigned i = 0; i < AXIS_KEEP_W; i++) begin
      keep_count = keep_count + NBYTES_W'(mac_hfh_rx_tkeep[i]);
    end
  end

  assign hfh_mac_rx_tready = !regs_dl_clear && !pb_busy
                             && (drop_frame || (ram_count < (PTR_W + 1)'(DEPTH)));
  assign accept = mac_hfh_rx_tvalid && hfh_mac_rx_tready;
  assign push = accept && !drop_frame;

  assign in_beat.data = mac_hfh_rx_tdata;
  assign in_beat.nbytes = keep_count;
  assign in_beat.last = mac_hfh_rx_tlast;
  assign in_beat.user = mac_hfh_rx_tuser;

  // A reset in mid-frame leaves the tail of that frame on the MAC side, so it is
  // dropped up to its tlast once the reset ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      drop_frame <= 1'b0;
    end else if (regs_dl_clear) begin
      drop_frame <= drop_frame || in_frame;
    end else if (accept) begin
      in_frame <= !mac_hfh_rx_tlast;
      if (mac_hfh_rx_tlast) begin
        drop_frame <= 1'b0;
      end
    end
  end

  // RAM
  hfh_ram_1r1w #(
      .WIDTH(IN_BEAT_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_req (rd_req),
      .rd_addr(rd_ptr),
      .rd_data(rd_data),
      .wr_req (push),
      .wr_addr(wr_ptr),
      .wr_data(in_beat)
  );

  // OUTPUT BUFFER
  hfh_rp_in_beat_t       out_mem   [2];
  logic                  out_wr;
  logic                  out_rd;
  logic            [1:0] out_count;
  logic                  pop;

  assign ig_fc_valid = (out_count != 2'd0);
  assign ig_fc_beat  = out_mem[out_rd];
  assign pop         = ig_fc_valid && fc_ig_ready;
  assign rd_req      = (ram_count != '0) && ((out_count + 2'(rd_pending)) < (2'd2 + 2'(pop)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      ram_count  <= '0;
      rd_pending <= 1'b0;
      out_wr     <= 1'b0;
      out_rd     <= 1'b0;
      out_count  <= '0;
    end else if (regs_dl_clear) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      ram_count  <= '0;
      rd_pending <= 1'b0;
      out_wr     <= 1'b0;
      out_rd     <= 1'b0;
      out_count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (rd_req) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      ram_count  <= ram_count + (PTR_W + 1)'(push) - (PTR_W + 1)'(rd_req);
      rd_pending <= rd_req;
      if (rd_pending) begin
        out_wr <= !out_wr;
      end
      if (pop) begin
        out_rd <= !out_rd;
      end
      out_count <= out_count + 2'(rd_pending) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pending) begin
      out_mem[out_wr] <= rd_data;
    end
  end

endmodule
