// Downlink frame buffer holding three prepared BFs per transmit port.
module hfh_dl_frame_buffer
  import hfh_pkg::*;
  import hfh_playout_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input hfh_port_cfg_t [NUM_PORTS-1:0] regs_port_cfg,

    // Only the BF start is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_port_time_t [NUM_PORTS-1:0] tim_tx_port_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_PORTS-1:0][FB_SLOT_W-1:0] pl_tx_next_slot,

    // LAYOUT
    output logic [NUM_PORTS-1:0][FB_ROW_IDX_W-1:0]                fb_rows,
    output logic [NUM_PORTS-1:0][    FB_SLOTS-1:0][FB_ADDR_W-1:0] fb_slot_base,

    // PLAYOUT WRITES
    input logic [FB_BANKS-1:0]                pl_fb_wr_valid,
    input logic [FB_BANKS-1:0][FB_ADDR_W-1:0] pl_fb_wr_addr,
    input logic [FB_BANKS-1:0][    ROW_W-1:0] pl_fb_wr_data,

    // MAPPER READS
    output logic [NUM_PORTS-1:0]                fb_tx_rd_open,
    output logic [NUM_PORTS-1:0]                fb_tx_rd_bank,
    input  logic [NUM_PORTS-1:0]                tx_fb_rd_valid,
    input  logic [NUM_PORTS-1:0][FB_ADDR_W-1:0] tx_fb_rd_addr,
    output logic [NUM_PORTS-1:0]                fb_tx_rd_rsp_valid,
    output logic [NUM_PORTS-1:0][    ROW_W-1:0] fb_tx_rd_rsp_data
);

  localparam int unsigned BANK_ADDR_W = FB_ADDR_W - 1;

  // LAYOUT
  // Each port owns a fixed region of three slots sized for option 10, so an
  // option change on one port never moves the BFs of another. This doubles
  // the rows that a layout packed by option would need.
  logic [NUM_PORTS-1:0][FB_ROW_IDX_W-1:0] rows_next;
  logic [NUM_PORTS-1:0][    FB_SLOTS-1:0] first_bank_q;  // bank of each slot's row 0

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      logic [MULT_W:0] mult;
      mult = {1'b0, option_mult(regs_port_cfg[port].option)} + 1'b1;
      rows_next[port] = FB_ROW_IDX_W'(mult >> 1);
      for (int unsigned slot = 0; slot < FB_SLOTS; slot++) begin
        logic [FB_ADDR_W-1:0] region;
        region = FB_ADDR_W'(port * FB_PORT_ROWS + slot * FB_SLOT_SPAN);
        fb_slot_base[port][slot] = region + FB_ADDR_W'(region[0] != first_bank_q[port][slot]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_rows <= '0;
    end else begin
      fb_rows <= rows_next;
    end
  end

  // SLOT ALIGNMENT
  // A mapper streams one row every other cycle and its read turns alternate
  // banks, so it keeps pace with two rows held only if each row's bank comes
  // up in the turn just before the row is due. BF T+2 starts 174 cycles
  // after BF T, two cycles on in the four-cycle read schedule, so its slot is
  // aligned to the bank that the port's turn shows when BF T starts. The
  // slot is free then, because BF T-1 has been sent, and the playout writes
  // it only later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_bank_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (tim_tx_port_time[port].bf_start) begin
          first_bank_q[port][slot_next(slot_next(pl_tx_next_slot[port]))] <= fb_tx_rd_bank[port];
        end
      end
    end
  end

  // READ SCHEDULE
  // Bank 0 serves port phase and bank 1 serves port phase+2, so every port
  // gets one read every other cycle on alternating banks.
  logic [FB_PHASE_W-1:0] phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      logic [FB_PHASE_W-1:0] distance;
      distance = phase - FB_PHASE_W'(port);
      fb_tx_rd_open[port] = !distance[0];
      fb_tx_rd_bank[port] = distance[1];
    end
  end

  // BANKS
  logic [FB_BANKS-1:0]                  bank_rd_req;
  logic [FB_BANKS-1:0][BANK_ADDR_W-1:0] bank_rd_addr;
  logic [FB_BANKS-1:0][      ROW_W-1:0] bank_rd_data;
  logic [FB_BANKS-1:0][     PORT_W-1:0] bank_rd_port;
  logic [FB_BANKS-1:0]                  bank_wr_req;
  logic [FB_BANKS-1:0][BANK_ADDR_W-1:0] bank_wr_addr;
  logic [FB_BANKS-1:0][      ROW_W-1:0] bank_wr_data;
  logic [FB_BANKS-1:0]                  rsp_valid_q;
  logic [FB_BANKS-1:0][     PORT_W-1:0] rsp_port_q;

  always_comb begin
    for (int unsigned bank = 0; bank < FB_BANKS; bank++) begin
      logic [FB_ADDR_W-1:0] addr;
      bank_rd_port[bank] = phase ^ PORT_W'(2 * bank);
      addr               = tx_fb_rd_addr[bank_rd_port[bank]];
      bank_rd_req[bank]  = tx_fb_rd_valid[bank_rd_port[bank]] && (addr[0] == 1'(bank));
      bank_rd_addr[bank] = addr[FB_ADDR_W-1:1];
      bank_wr_req[bank]  = 1'b0;
      bank_wr_addr[bank] = '0;
      bank_wr_data[bank] = '0;
      for (int unsigned lane = 0; lane < FB_BANKS; lane++) begin
        if (pl_fb_wr_valid[lane] && (pl_fb_wr_addr[lane][0] == 1'(bank))) begin
          bank_wr_req[bank]  = 1'b1;
          bank_wr_addr[bank] = pl_fb_wr_addr[lane][FB_ADDR_W-1:1];
          bank_wr_data[bank] = pl_fb_wr_data[lane];
        end
      end
    end
  end

  // A bank deeper than 128 rows is split there, so the rows above take one row
  // of small macros instead of a second row of the large ones.
  localparam int unsigned LOW_DEPTH = (FB_BANK_DEPTH > 128) ? 128 : FB_BANK_DEPTH;
  localparam int unsigned HIGH_DEPTH = FB_BANK_DEPTH - LOW_DEPTH;

  for (genvar bank = 0; bank < FB_BANKS; bank++) begin : g_bank
    if (HIGH_DEPTH == 0) begin : g_whole
      hfh_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(FB_BANK_DEPTH)
      ) u_ram (
          .clk    (clk),
          .rd_req (bank_rd_req[bank]),
          .rd_addr(bank_rd_addr[bank]),
          .rd_data(bank_rd_data[bank]),
          .wr_req (bank_wr_req[bank]),
          .wr_addr(bank_wr_addr[bank]),
          .wr_data(bank_wr_data[bank])
      );
    end else begin : g_split
      localparam int unsigned LOW_ADDR_W = $clog2(LOW_DEPTH);
      localparam int unsigned HIGH_ADDR_W = (HIGH_DEPTH > 1) ? $clog2(HIGH_DEPTH) : 1;

      logic                  rd_high;
      logic                  wr_high;
      logic                  rd_high_q;  // part that the last read went to
      logic [LOW_ADDR_W-1:0] rd_offset;
      logic [LOW_ADDR_W-1:0] wr_offset;
      logic [     ROW_W-1:0] low_rd_data;
      logic [     ROW_W-1:0] high_rd_data;

      assign rd_high   = (bank_rd_addr[bank] >= BANK_ADDR_W'(LOW_DEPTH));
      assign wr_high   = (bank_wr_addr[bank] >= BANK_ADDR_W'(LOW_DEPTH));
      assign rd_offset = LOW_ADDR_W'(bank_rd_addr[bank]);
      assign wr_offset = LOW_ADDR_W'(bank_wr_addr[bank]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_high_q <= 1'b0;
        end else if (bank_rd_req[bank]) begin
          rd_high_q <= rd_high;
        end
      end

      hfh_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(LOW_DEPTH)
      ) u_low (
          .clk    (clk),
          .rd_req (bank_rd_req[bank] && !rd_high),
          .rd_addr(rd_offset),
          .rd_data(low_rd_data),
          .wr_req (bank_wr_req[bank] && !wr_high),
          .wr_addr(wr_offset),
          .wr_data(bank_wr_data[bank])
      );

      hfh_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(HIGH_DEPTH),
          .MACRO(1'b1)
      ) u_high (
          .clk    (clk),
          .rd_req (bank_rd_req[bank] && rd_high),
          .rd_addr(HIGH_ADDR_W'(rd_offset)),
          .rd_data(high_rd_data),
          .wr_req (bank_wr_req[bank] && wr_high),
          .wr_addr(HIGH_ADDR_W'(wr_offset)),
          .wr_data(bank_wr_data[bank])
      );

      assign bank_rd_data[bank] = rd_high_q ? high_rd_data : low_rd_data;
    end
  end

  // READ RESPONSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
      rsp_port_q  <= '0;
    end else begin
      rsp_valid_q <= bank_rd_req;
      rsp_port_q  <= bank_rd_port;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      fb_tx_rd_rsp_valid[port] = 1'b0;
      fb_tx_rd_rsp_data[port]  = bank_rd_data[0];
      for (int unsigned bank = 0; bank < FB_BANKS; bank++) begin
        if (rsp_valid_q[bank] && (rsp_port_q[bank] == PORT_W'(port))) begin
          fb_tx_rd_rsp_valid[port] = 1'b1;
          fb_tx_rd_rsp_data[port]  = bank_rd_data[bank];
        end
      end
    end
  end

endmodule
