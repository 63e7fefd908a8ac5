// CPRI transmit mapper sending one port's prepared BFs with their control words.
module hfh_cpri_tx_mapper
  import hfh_pkg::*;
  import hfh_playout_pkg::*;
#(
    parameter int unsigned PREFETCH_ROWS = 2
) (
    input logic clk,
    input logic rst_n,

    // The ring and offset fields belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_port_cfg_t  regs_port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           regs_dl_clear,
    input hfh_port_time_t tim_tx_port_time,
    input hfh_cw_tx_t     tn_tm_cw,

    // PREPARED BFS
    input logic [   FB_SLOT_W-1:0]                pl_tx_next_slot,
    input logic [    FB_SLOTS-1:0]                pl_tx_slot_ready,
    input logic                                   pl_tx_discard,
    input logic [FB_ROW_IDX_W-1:0]                fb_rows,
    input logic [    FB_SLOTS-1:0][FB_ADDR_W-1:0] fb_slot_base,

    // FRAME BUFFER READ
    input  logic                 fb_tx_rd_open,
    input  logic                 fb_tx_rd_bank,
    output logic                 tx_fb_rd_valid,
    output logic [FB_ADDR_W-1:0] tx_fb_rd_addr,
    input  logic                 fb_tx_rd_rsp_valid,
    input  logic [    ROW_W-1:0] fb_tx_rd_rsp_data,

    // CPRI TRANSMIT
    output logic              hfh_pcs_tx_valid,
    output logic [BEAT_W-1:0] hfh_pcs_tx_data,
    output logic              hfh_pcs_tx_bf_start,
    output logic [   Z_W-1:0] hfh_pcs_tx_z,
    output logic [   X_W-1:0] hfh_pcs_tx_x
);

  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_ROWS + 1);
  localparam int unsigned FIFO_PTR_W = $clog2(PREFETCH_ROWS);
  localparam logic [7:0] SYNC_BYTE = 8'hBC;
  localparam int unsigned NS_W = $clog2(CW_NS_COUNT);

  logic                                port_on;
  logic [       MULT_W-1:0]            mult;
  logic                                bf_begin;
  logic                                bf_good;
  logic                                send;
  logic [       MULT_W-1:0]            beat;
  logic                                beat_last;
  logic                                pop;
  logic                                push;
  logic                                flush;
  logic [   PREFETCH_W-1:0]            threshold;

  // SENDER STATE
  logic                                active_q;
  logic                                good_q;
  logic [       MULT_W-1:0]            beat_q;
  logic [          Z_W-1:0]            z_q;
  logic [          X_W-1:0]            x_q;

  // PREFETCH STATE
  logic [    FB_SLOT_W-1:0]            fetch_slot_q;
  logic [ FB_ROW_IDX_W-1:0]            fetch_row_q;
  logic                                inflight_q;
  logic [   PREFETCH_W-1:0]            level_q;  // rows held
  logic [   FIFO_PTR_W-1:0]            rd_ptr_q;
  logic [   FIFO_PTR_W-1:0]            wr_ptr_q;
  logic [PREFETCH_ROWS-1:0][ROW_W-1:0] fifo_q;

  // An option change restarts the port as if it had been switched off for
  // a cycle, because rows fetched for the old option no longer fit. The
  // playout drops its prepared BFs in the same cycle.
  logic [     OPTION_W-1:0]            option_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      option_q <= '0;
    end else begin
      option_q <= regs_port_cfg.option;
    end
  end

  assign mult = option_mult(regs_port_cfg.option);
  assign port_on = regs_port_cfg.enable && option_valid(
      regs_port_cfg.option
  ) && (regs_port_cfg.option == option_q);
  assign bf_begin = port_on && tim_tx_port_time.bf_start;
  assign threshold = (fb_rows < FB_ROW_IDX_W'(PREFETCH_ROWS)) ? PREFETCH_W'(fb_rows)
                                                              : PREFETCH_W'(PREFETCH_ROWS);

  // A BF is sent from the buffer only when its first rows are already held
  // and its slot starts on the bank that keeps two rows enough. Otherwise it
  // goes out with zero IQ and its rows are skipped.
  logic slot_aligned;

  assign slot_aligned = (fb_slot_base[fetch_slot_q][0] != fb_tx_rd_bank);
  assign bf_good = (fetch_slot_q == pl_tx_next_slot) && (level_q >= threshold) &&
      (threshold != '0) && slot_aligned && !pl_tx_discard;
  assign flush = bf_begin && !bf_good;

  // BEAT SEQUENCE
  assign send = bf_begin || active_q;
  assign beat = bf_begin ? '0 : beat_q;
  assign beat_last = (beat == mult - 1'b1);
  assign pop = send && (bf_begin ? bf_good : good_q) && (beat[0] || beat_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      good_q   <= 1'b0;
      beat_q   <= '0;
      z_q      <= '0;
      x_q      <= '0;
    end else begin
      if (bf_begin) begin
        good_q <= bf_good;
        z_q    <= tim_tx_port_time.z;
        x_q    <= tim_tx_port_time.x;
      end
      if (send) begin
        active_q <= !beat_last && port_on;
        beat_q   <= beat + 1'b1;
      end
    end
  end

  // CONTROL WORD
  logic [7:0] control_byte;

  always_comb begin
    control_byte = '0;
    case (tim_tx_port_time.x)
      8'd0: control_byte = SYNC_BYTE;
      8'd64: control_byte = tim_tx_port_time.z;
      8'd128: control_byte = tim_tx_port_time.rfn[7:0];
      8'd192: control_byte = {4'd0, tim_tx_port_time.rfn[RFN_W-1:8]};
      8'd2, 8'd66, 8'd130, 8'd194:
      control_byte = regs_port_cfg.subchannel2[{tim_tx_port_time.x[7:6], 3'b000}+:8];
      default: control_byte = '0;
    endcase
  end

  // TUNNELED WORD
  // The sync, HFN and BFN words are kept even if the tunnel marks them,
  // because a wrong byte there breaks the link.
  logic [CW_BYTE_CNT_W-1:0] tcw_bytes;
  logic                     tunnel_hit;
  logic [   BEAT_BYTES-1:0] tunnel_bytes;

  assign tcw_bytes = option_tcw_bytes(regs_port_cfg.option);
  assign tunnel_hit = tn_tm_cw.valid && (tn_tm_cw.z == tim_tx_port_time.z) &&
                      (tn_tm_cw.x == tim_tx_port_time.x) && (tim_tx_port_time.x[NS_W-1:0] != '0);

  always_comb begin
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      tunnel_bytes[i] = tunnel_hit && (CW_BYTE_CNT_W'(i) < tcw_bytes);
    end
  end

  // BEAT OUTPUT
  logic [ ROW_W-1:0] head_row;
  logic [BEAT_W-1:0] iq_beat;

  assign head_row = fifo_q[rd_ptr_q];

  always_comb begin
    iq_beat = beat[0] ? head_row[ROW_W-1:BEAT_W] : head_row[BEAT_W-1:0];
    if (!(bf_begin ? bf_good : good_q) || regs_dl_clear) begin
      iq_beat = '0;
    end
    hfh_pcs_tx_valid    = send;
    hfh_pcs_tx_bf_start = bf_begin;
    hfh_pcs_tx_z        = bf_begin ? tim_tx_port_time.z : z_q;
    hfh_pcs_tx_x        = bf_begin ? tim_tx_port_time.x : x_q;
    hfh_pcs_tx_data     = iq_beat;
    if (bf_begin) begin
      hfh_pcs_tx_data[7:0] = control_byte;
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        if (tunnel_bytes[i]) begin
          hfh_pcs_tx_data[8*i+:8] = tn_tm_cw.word[8*i+:8];
        end
      end
    end
    if (!send) begin
      hfh_pcs_tx_data = '0;
    end
  end

  // PREFETCH
  // Rows are read in order, first the rest of the BF being sent, then the
  // next BF once the playout has finished it. The pointer never runs past the
  // next BF, so the slot ring cannot alias.
  logic [ FB_ADDR_W-1:0] fetch_addr;
  logic                  fetch_more;
  logic [PREFETCH_W-1:0] held;

  assign fetch_addr = fb_slot_base[fetch_slot_q] + FB_ADDR_W'(fetch_row_q);
  assign fetch_more = pl_tx_slot_ready[fetch_slot_q] && (fetch_row_q < fb_rows);
  assign held = level_q + PREFETCH_W'(inflight_q) - PREFETCH_W'(pop);

  assign tx_fb_rd_valid = port_on && !flush && fetch_more && fb_tx_rd_open &&
                          (fb_tx_rd_bank == fetch_addr[0]) &&
                          (held < PREFETCH_W'(PREFETCH_ROWS));
  assign tx_fb_rd_addr = fetch_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_slot_q <= '0;
      fetch_row_q  <= '0;
    end else if (!port_on) begin
      fetch_slot_q <= pl_tx_next_slot;
      fetch_row_q  <= '0;
    end else if (flush) begin
      fetch_slot_q <= slot_next(pl_tx_next_slot);
      fetch_row_q  <= '0;
    end else if (tx_fb_rd_valid && (fetch_row_q == fb_rows - 1'b1) &&
                 (fetch_slot_q != pl_tx_next_slot)) begin
      fetch_slot_q <= pl_tx_next_slot;
      fetch_row_q  <= '0;
    end else if (tx_fb_rd_valid) begin
      fetch_row_q <= fetch_row_q + 1'b1;
    end else if ((fetch_row_q == fb_rows) && (fetch_slot_q != pl_tx_next_slot)) begin
      fetch_slot_q <= pl_tx_next_slot;
      fetch_row_q  <= '0;
    end
  end

  // ROW FIFO
  assign push = inflight_q && fb_tx_rd_rsp_valid && !flush && port_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
      level_q    <= '0;
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
    end else if (flush || !port_on) begin
      inflight_q <= 1'b0;
      level_q    <= '0;
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
    end else begin
      inflight_q <= tx_fb_rd_valid;
      level_q    <= level_q + PREFETCH_W'(push) - PREFETCH_W'(pop);
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == FIFO_PTR_W'(PREFETCH_ROWS - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == FIFO_PTR_W'(PREFETCH_ROWS - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_q[wr_ptr_q] <= fb_tx_rd_rsp_data;
    end
  end

endmodule
