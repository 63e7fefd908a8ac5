// Release sweep that frees downlink page slots and clears valid bits behind each port's release position.
module hfh_pool_sweep
  import hfh_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             busy,
    input hfh_dl_flow_cfg_t [NUM_FLOWS-1:0] regs_dl_flow_cfg,
    input logic             [NUM_FLOWS-1:0] flow_busy,
    input hfh_bf_pos_t      [NUM_PORTS-1:0] release_pos,

    // PAGE SLOT FREE
    output logic             map_valid,
    input  logic             map_ready,
    output logic [MAP_W-1:0] map_entry,

    // VALID BIT CLEAR
    output logic              clear_valid,
    input  logic              clear_ready,
    output logic [FLOW_W-1:0] clear_flow,
    output logic [       1:0] clear_word,
    output logic [       5:0] clear_low,
    output logic [       6:0] clear_high,

    output hfh_bf_pos_t [NUM_PORTS-1:0] swept_pos
);

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [PAGE_SLOT_W-1:0]  page;        // page slot holding the release position
    logic [MSG_SLOT_W-1:0]   slot;        // message slot holding the release position
    logic [PAGE_SLOT_W:0]    ring_pages;
    logic [MSG_SLOT_W:0]     ring_slots;
    logic [MAP_W-1:0]        map_base;
  } target_t;

  logic [FLOW_W-1:0] next_flow;
  logic [PORT_W-1:0] next_port;
  logic [NLOG_W-1:0] next_n_log2;
  logic [MSG_BYTE_W-1:0] next_slot_bytes;
  logic [X_W-1:0] next_x;
  logic [MSG_SLOT_W-1:0] next_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [21:0] next_byte;  // only the page slot bits are used
  /* verilator lint_on UNUSEDSIGNAL */
  logic [21:0] next_ring_bytes;
  hfh_bf_pos_t [NUM_PORTS-1:0] snapshot;  // release positions of the pass being computed
  hfh_bf_pos_t [NUM_PORTS-1:0] pass_pos;  // release positions of the pass being swept
  target_t computed;
  target_t sweeping;
  logic computed_valid;
  logic sweeping_valid;
  logic take;
  logic done;

  typedef struct packed {
    logic [PAGE_SLOT_W-1:0] page;
    logic [MSG_SLOT_W-1:0]  slot;
  } cursor_t;

  logic [NUM_FLOWS-1:0] started;
  cursor_t cursor_rdata;
  cursor_t cursor_held;  // cursor of the flow being swept after its first cycle
  cursor_t cursor_next;
  logic cursor_fresh;  // first cycle of a flow, cursor straight from the RAM
  logic cursor_write;

  logic active;
  logic [PAGE_SLOT_W-1:0] page;
  logic [MSG_SLOT_W-1:0] slot;
  logic [PAGE_SLOT_W-1:0] page_next;
  logic [MSG_SLOT_W-1:0] slot_next;
  logic [5:0] slot_low;
  logic [6:0] slot_high;
  logic [MSG_SLOT_W:0] slot_end;
  logic page_done;
  logic slot_done;

  // TARGETS
  // Flow 0 opens a pass and takes a fresh snapshot of the release positions.
  assign next_port       = regs_dl_flow_cfg[next_flow].port;
  assign next_n_log2     = regs_dl_flow_cfg[next_flow].n_log2;
  assign next_slot_bytes = regs_dl_flow_cfg[next_flow].slot_bytes;
  assign next_x          = (next_flow == '0) ? release_pos[next_port].x : snapshot[next_port].x;
  assign next_slot       = next_x >> next_n_log2;
  assign next_byte       = 22'(next_slot) * 22'(next_slot_bytes);
  assign next_ring_bytes = (22'(next_slot_bytes) << 8) >> next_n_log2;

  assign take            = !sweeping_valid || done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_flow      <= '0;
      computed_valid <= 1'b0;
      snapshot       <= '0;
    end else if (!computed_valid || take) begin
      next_flow      <= next_flow + 1'b1;
      computed_valid <= 1'b1;
      if (next_flow == '0) begin
        snapshot <= release_pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!computed_valid || take) begin
      computed.flow       <= next_flow;
      computed.slot       <= next_slot;
      computed.page       <= next_byte[8+:PAGE_SLOT_W];
      computed.ring_pages <= (PAGE_SLOT_W + 1)'((next_ring_bytes + 22'd255) >> 8);
      computed.ring_slots <= 9'd256 >> next_n_log2;
      computed.map_base   <= regs_dl_flow_cfg[next_flow].map_base;
    end
  end

  // PASS BOOKKEEPING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_valid <= 1'b0;
      pass_pos       <= '0;
      swept_pos      <= '0;
    end else begin
      if (take) begin
        sweeping_valid <= computed_valid;
        if (computed_valid && (computed.flow == '0)) begin
          pass_pos <= snapshot;
        end
      end
      if (sweeping_valid && done && (sweeping.flow == FLOW_W'(NUM_FLOWS - 1))) begin
        swept_pos <= pass_pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      sweeping.flow       <= computed.flow;
      sweeping.page       <= computed.page;
      sweeping.slot       <= computed.slot;
      sweeping.ring_pages <= computed.ring_pages;
      sweeping.ring_slots <= computed.ring_slots;
      sweeping.map_base   <= computed.map_base;
    end
  end

  // SWEEP OF ONE FLOW
  assign active = sweeping_valid && !busy && regs_dl_flow_cfg[sweeping.flow].enable &&
      !flow_busy[sweeping.flow];
  assign page = cursor_fresh ? cursor_rdata.page : cursor_held.page;
  assign slot = cursor_fresh ? cursor_rdata.slot : cursor_held.slot;

  assign page_next = ((PAGE_SLOT_W + 1)'(page) + 1'b1 == sweeping.ring_pages) ? '0 : page + 1'b1;

  // Valid bits are cleared a 64-bit word at a time, up to the release slot or
  // the end of the word, whichever comes first.
  always_comb begin
    slot_low = slot[5:0];
    if ((sweeping.slot[7:6] == slot[7:6]) && (sweeping.slot > slot)) begin
      slot_high = {1'b0, sweeping.slot[5:0]};
    end else if (sweeping.ring_slots < 9'd64) begin
      slot_high = sweeping.ring_slots[6:0];
    end else begin
      slot_high = 7'd64;
    end
    slot_end  = {1'b0, slot[7:6], 6'd0} + 9'(slot_high);
    slot_next = (slot_end >= sweeping.ring_slots) ? '0 : slot_end[MSG_SLOT_W-1:0];
  end

  assign clear_low   = slot_low;
  assign clear_high  = slot_high;

  assign map_valid   = active && started[sweeping.flow] && (page != sweeping.page);
  assign map_entry   = sweeping.map_base + page;
  assign clear_valid = active && started[sweeping.flow] && (slot != sweeping.slot);
  assign clear_flow  = sweeping.flow;
  assign clear_word  = slot[7:6];

  assign page_done   = !map_valid || (map_ready && (page_next == sweeping.page));
  assign slot_done   = !clear_valid || (clear_ready && (slot_next == sweeping.slot));
  assign done        = !active || !started[sweeping.flow] || (page_done && slot_done);

  // CURSORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= '0;
    end else begin
      if (active && !started[sweeping.flow]) begin
        started[sweeping.flow] <= 1'b1;
      end
      for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
        if (busy || flow_busy[flow] || !regs_dl_flow_cfg[flow].enable) begin
          started[flow] <= 1'b0;
        end
      end
    end
  end

  // The cursors live in a RAM indexed by flow. A flow's cursor is read as the
  // flow is taken into the sweep, held while it is swept and written through
  // on every step.
  always_comb begin
    cursor_next.page = page;
    cursor_next.slot = slot;
    cursor_write     = 1'b0;
    if (active && !started[sweeping.flow]) begin
      cursor_next.page = sweeping.page;
      cursor_next.slot = sweeping.slot;
      cursor_write     = 1'b1;
    end else begin
      if (map_valid && map_ready) begin
        cursor_next.page = page_next;
        cursor_write     = 1'b1;
      end
      if (clear_valid && clear_ready) begin
        cursor_next.slot = slot_next;
        cursor_write     = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_fresh <= 1'b0;
    end else begin
      cursor_fresh <= take && computed_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sweeping_valid) begin
      cursor_held <= cursor_next;
    end
  end

  hfh_ram_1r1w #(
      .WIDTH($bits(cursor_t)),
      .DEPTH(NUM_FLOWS),
      .MACRO(1'b1)
  ) u_cursors (
      .clk    (clk),
      .rd_req (take && computed_valid),
      .rd_addr(computed.flow),
      .rd_data(cursor_rdata),
      .wr_req (cursor_write),
      .wr_addr(sweeping.flow),
      .wr_data(cursor_next)
  );

endmodule
