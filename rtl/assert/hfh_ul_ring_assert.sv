// Ties every uplink ring read of the demapper to the BF that the framer wrote into the slot.
module hfh_ul_ring_assert
  import hfh_pkg::*;
#(
    parameter int unsigned MSG_ENTRIES = 16,
    localparam int unsigned ENTRY_W = $clog2(MSG_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic regs_ul_clear,

    // FRAMER WRITES
    input logic [NUM_PORTS-1:0]                 fr_write,  // a BF begins and is written
    input logic [NUM_PORTS-1:0][UL_BFCNT_W-1:0] fr_count,
    input logic [NUM_PORTS-1:0][ UL_RING_W-1:0] fr_slot,
    input logic [NUM_PORTS-1:0][UL_BFCNT_W-1:0] fr_limit,

    // DEMAPPER CUTTER
    input logic                  cut_load,                        // a message enters the cutter
    input logic [   ENTRY_W-1:0] cut_load_entry,
    input logic [ UL_RING_W-1:0] cut_load_slot_b,
    input logic [ UL_RING_W-1:0] cut_load_ring_bfs,
    input logic                  cut_load_cw,
    input logic                  cut_issue,
    input logic                  cut_single,
    input logic                  cut_pair,
    input logic                  cut_bf_end,
    input logic [    PORT_W-1:0] entry_port       [MSG_ENTRIES],
    input logic [UL_BFCNT_W-1:0] entry_count      [MSG_ENTRIES]
);

  // SHADOW OF THE RINGS
  // BF count last written into each slot, and the newest BF written per port. A disabled port
  // keeps its entries, because messages picked before the disable are still read.
  logic [NUM_PORTS-1:0][UL_RING_MAX-1:0]                 shadow_valid_q;
  logic [NUM_PORTS-1:0][UL_RING_MAX-1:0][UL_BFCNT_W-1:0] shadow_count_q;
  logic [NUM_PORTS-1:0][ UL_BFCNT_W-1:0]                 newest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (fr_write[p]) begin
          shadow_valid_q[p][fr_slot[p]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (fr_write[p]) begin
        shadow_count_q[p][fr_slot[p]] <= fr_count[p];
        newest_q[p] <= fr_count[p];
      end
    end
  end

  // CUTTER PROGRESS
  // Slot and BF count of the cutter's BF a, the BF of its next piece
  logic                  msg_cw_q;
  logic [    PORT_W-1:0] msg_port_q;
  logic [UL_BFCNT_W-1:0] msg_first_q;
  logic [UL_BFCNT_W-1:0] bf_count_q;
  logic [ UL_RING_W-1:0] bf_slot_q;
  logic [ UL_RING_W-1:0] ring_bfs_q;

  function automatic logic [UL_RING_W-1:0] slot_step(input logic [UL_RING_W-1:0] slot,
                                                     input logic [UL_RING_W-1:0] ring_bfs,
                                                     input logic [1:0] steps);
    logic [UL_RING_W:0] sum;
    sum = {1'b0, slot} + (UL_RING_W + 1)'(steps);
    if (sum >= (UL_RING_W + 1)'(ring_bfs)) begin
      sum = sum - (UL_RING_W + 1)'(ring_bfs);
    end
    return UL_RING_W'(sum);
  endfunction

  always_ff @(posedge clk) begin
    if (cut_load) begin
      msg_cw_q <= cut_load_cw;
      msg_port_q <= entry_port[cut_load_entry];
      msg_first_q <= entry_count[cut_load_entry];
      bf_count_q <= entry_count[cut_load_entry];
      bf_slot_q   <= (cut_load_slot_b == '0) ? cut_load_ring_bfs - UL_RING_W'('d1)
                                             : cut_load_slot_b - UL_RING_W'('d1);
      ring_bfs_q <= cut_load_ring_bfs;
    end else if (cut_issue && cut_single) begin
      bf_count_q <= bf_count_q + UL_BFCNT_W'('d2);
      bf_slot_q  <= slot_step(bf_slot_q, ring_bfs_q, 2'd2);
    end else if (cut_issue && cut_bf_end) begin
      bf_count_q <= bf_count_q + UL_BFCNT_W'('d1);
      bf_slot_q  <= slot_step(bf_slot_q, ring_bfs_q, 2'd1);
    end
  end

  // READ CHECKS
  logic                  second_bf;  // the other lane's piece lies in BF a + 1
  logic [ UL_RING_W-1:0] second_slot;
  logic                  first_holds;
  logic                  second_holds;
  logic [UL_BFCNT_W-1:0] newest_age;

  assign second_bf = cut_single && cut_pair;
  assign second_slot = slot_step(bf_slot_q, ring_bfs_q, 2'd1);
  assign first_holds = shadow_valid_q[msg_port_q][bf_slot_q]
                       && (shadow_count_q[msg_port_q][bf_slot_q] == bf_count_q);
  assign second_holds = !second_bf
                        || (shadow_valid_q[msg_port_q][second_slot]
                            && (shadow_count_q[msg_port_q][second_slot]
                                == bf_count_q + UL_BFCNT_W'('d1)));
  assign newest_age = newest_q[msg_port_q] - msg_first_q;

  a_slot_holds_bf :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    cut_issue && !msg_cw_q |-> first_holds && second_holds)
  else $error("demapper reads a ring slot that holds another BF");

  // Padded last rows reach up to the framer's limit, so no BF past it may have been written
  a_no_write_past_limit :
  assert property (@(posedge clk) disable iff (!rst_n || regs_ul_clear)
    cut_issue && !msg_cw_q |-> (newest_age <= fr_limit[msg_port_q]))
  else $error("framer wrote past the protection limit of a message being read");

endmodule

bind hfh_top hfh_ul_ring_assert u_ul_ring_assert (
    .clk(clk),
    .rst_n(rst_n_sync),
    .regs_ul_clear(regs_ul_clear),
    .fr_write({
      g_rx_framer[3].u_rx_framer.beat_start && g_rx_framer[3].u_rx_framer.start_write,
      g_rx_framer[2].u_rx_framer.beat_start && g_rx_framer[2].u_rx_framer.start_write,
      g_rx_framer[1].u_rx_framer.beat_start && g_rx_framer[1].u_rx_framer.start_write,
      g_rx_framer[0].u_rx_framer.beat_start && g_rx_framer[0].u_rx_framer.start_write
    }),
    .fr_count({
      g_rx_framer[3].u_rx_framer.next_count_q,
      g_rx_framer[2].u_rx_framer.next_count_q,
      g_rx_framer[1].u_rx_framer.next_count_q,
      g_rx_framer[0].u_rx_framer.next_count_q
    }),
    .fr_slot({
      g_rx_framer[3].u_rx_framer.next_slot_q,
      g_rx_framer[2].u_rx_framer.next_slot_q,
      g_rx_framer[1].u_rx_framer.next_slot_q,
      g_rx_framer[0].u_rx_framer.next_slot_q
    }),
    .fr_limit({
      g_rx_framer[3].u_rx_framer.cfg_overrun_limit_q,
      g_rx_framer[2].u_rx_framer.cfg_overrun_limit_q,
      g_rx_framer[1].u_rx_framer.cfg_overrun_limit_q,
      g_rx_framer[0].u_rx_framer.cfg_overrun_limit_q
    }),
    .cut_load(u_ul_demapper.ctx_pop),
    .cut_load_entry(u_ul_demapper.ctx_head.entry),
    .cut_load_slot_b(u_ul_demapper.ctx_head.slot_b),
    .cut_load_ring_bfs(u_ul_demapper.ctx_head.ring_bfs),
    .cut_load_cw(u_ul_demapper.ctx_head.cw),
    .cut_issue(u_ul_demapper.cut_issue),
    .cut_single(u_ul_demapper.cut_single),
    .cut_pair(u_ul_demapper.cut_pair),
    .cut_bf_end(u_ul_demapper.cut_bf_end),
    .entry_port(u_ul_demapper.entry_port),
    .entry_count(u_ul_demapper.entry_count)
);
