// CPRI receive framer for one port, packing each IQ block into the port's uplink ring.
module hfh_cpri_rx_framer
  import hfh_pkg::*;
#(
    parameter int unsigned PORT            = 0,
    parameter int unsigned ROW_FIFO_DEPTH  = 4,
    parameter int unsigned DONE_FIFO_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // PCS
    input logic              pcs_hfh_rx_valid,
    input logic [BEAT_W-1:0] pcs_hfh_rx_data,
    input logic              pcs_hfh_rx_bf_start,
    input logic [   Z_W-1:0] pcs_hfh_rx_z,
    input logic [   X_W-1:0] pcs_hfh_rx_x,
    input logic              pcs_hfh_rx_sync,

    // CONFIGURATION
    /* verilator lint_off UNUSEDSIGNAL */  // transmit fields belong to the mapper
    input hfh_port_cfg_t regs_port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          regs_ul_stop,
    input logic          regs_ul_clear,
    input logic          pb_busy,

    // RING WRITES
    output logic         fr_pb_wr_valid,
    input  logic         pb_fr_wr_ready,
    output hfh_pool_wr_t fr_pb_wr,
    input  logic         pb_fr_wr_done,

    // SCHEDULER AND DEMAPPER
    output logic                              fr_sch_bf_done_valid,
    output hfh_ul_bf_done_t                   fr_sch_bf_done,
    output logic            [UL_RING_MAX-1:0] fr_sch_ring_good,
    output logic            [ UL_BFCNT_W-1:0] fr_sch_next_count,
    input  logic                              sch_fr_protect_valid,
    input  logic            [ UL_BFCNT_W-1:0] sch_fr_protect_count,
    input  logic                              dm_fr_protect_valid,
    input  logic            [ UL_BFCNT_W-1:0] dm_fr_protect_count,
    input  logic            [ UL_STAMP_W-1:0] sch_fr_tick,

    // CONTROL-WORD TUNNEL
    output logic         fr_tn_cw_valid,
    output hfh_cw_word_t fr_tn_cw,

    // STATUS AND EVENTS
    output logic                        fr_regs_rf_start,
    output logic            [RFN_W-1:0] fr_regs_rfn,
    output logic                        fr_regs_in_sync,
    output hfh_global_evt_t             fr_regs_evt
);

  localparam int unsigned RING_BYTE_W = 16;
  localparam int unsigned RING_ROW_W = RING_BYTE_W - 5;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned BEAT_IDX_W = 6;
  localparam int unsigned CHUNK_CNT_W = 5;  // 0 to 16 bytes
  localparam int unsigned EVT_CNT_W = 3;

  localparam hfh_global_cnt_e EVT_SYNC_LOSS = hfh_global_cnt_e'(7'(GCNT_PORT0_SYNC_LOSS) + 7'(PORT));
  localparam hfh_global_cnt_e EVT_SEQUENCE = hfh_global_cnt_e'(7'(GCNT_PORT0_SEQUENCE) + 7'(PORT));
  localparam hfh_global_cnt_e EVT_OVERRUN = hfh_global_cnt_e'(7'(GCNT_PORT0_UL_OVERRUN) + 7'(PORT));

  typedef struct packed {
    logic [RFN_LOW_W-1:0] rfn;
    logic [Z_W-1:0]       z;
    logic [X_W-1:0]       x;
  } bf_stamp_t;

  // CONFIGURATION DECODE
  logic                  cfg_enable_q;
  logic [    MULT_W-1:0] cfg_mult_q;
  logic [ IQ_BYTE_W-1:0] cfg_iq_bytes_q;
  logic [           1:0] cfg_first_iq_beat_q;  // beat holding IQ byte 0
  logic [           3:0] cfg_first_iq_skip_q;  // W0 bytes in that beat
  logic [ UL_RING_W-1:0] cfg_ring_bfs_q;
  logic [UL_BFCNT_W-1:0] cfg_overrun_limit_q;
  logic [    PAGE_W-1:0] cfg_ring_base_q;
  logic [    MULT_W-1:0] cfg_mult;
  logic [UL_BFCNT_W-1:0] cfg_overrun_limit;
  logic                  port_active;

  // The last row of a BF is flushed padded and rewritten when the next BF fills it. At m = 1
  // that padded row can reach three slots ahead (a BF in slot 14 mod 32 ends on a row's first
  // byte), so the overrun limit drops from R-2 to R-4 to keep the padding off the protected slot.
  always_comb begin
    cfg_mult = option_mult(regs_port_cfg.option);
    if (cfg_mult == MULT_W'('d1)) begin
      cfg_overrun_limit = UL_BFCNT_W'(regs_port_cfg.ul_ring_bfs) - UL_BFCNT_W'('d4);
    end else begin
      cfg_overrun_limit = UL_BFCNT_W'(regs_port_cfg.ul_ring_bfs) - UL_BFCNT_W'('d2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_enable_q        <= 1'b0;
      cfg_mult_q          <= MULT_W'('d1);
      cfg_iq_bytes_q      <= IQ_BYTE_W'('d15);
      cfg_first_iq_beat_q <= '0;
      cfg_first_iq_skip_q <= 4'd1;
      cfg_ring_bfs_q      <= UL_RING_W'('d20);
      cfg_overrun_limit_q <= '0;
      cfg_ring_base_q     <= '0;
    end else begin
      cfg_enable_q        <= regs_port_cfg.enable && option_valid(regs_port_cfg.option);
      cfg_mult_q          <= cfg_mult;
      cfg_iq_bytes_q      <= option_iq_bytes(regs_port_cfg.option);
      cfg_first_iq_beat_q <= cfg_mult[5:4];
      cfg_first_iq_skip_q <= cfg_mult[3:0];
      cfg_ring_bfs_q      <= regs_port_cfg.ul_ring_bfs;
      cfg_overrun_limit_q <= cfg_overrun_limit;
      cfg_ring_base_q     <= regs_port_cfg.ul_ring_base;
    end
  end

  // A port enabled again waits until no pick made before its disable is still held. Those picks
  // count BFs of the old numbering, so the new one could not be checked against them.
  logic held_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_wait_q <= 1'b1;
    end else if (!cfg_enable_q) begin
      held_wait_q <= 1'b1;
    end else if (!sch_fr_protect_valid && !dm_fr_protect_valid) begin
      held_wait_q <= 1'b0;
    end
  end

  // Tracking restarts whenever the port is off or the uplink is cleared
  assign port_active = cfg_enable_q && !held_wait_q && !regs_ul_clear;

  // INPUT REGISTERS
  logic              in_valid_q;
  logic              in_start_q;
  logic              in_sync_q;
  logic              in_sync_prev_q;
  logic [BEAT_W-1:0] in_data_q;
  logic [   Z_W-1:0] in_z_q;
  logic [   X_W-1:0] in_x_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q     <= 1'b0;
      in_start_q     <= 1'b0;
      in_sync_q      <= 1'b0;
      in_sync_prev_q <= 1'b0;
    end else begin
      in_valid_q     <= pcs_hfh_rx_valid && cfg_enable_q;
      in_start_q     <= pcs_hfh_rx_bf_start;
      in_sync_q      <= pcs_hfh_rx_sync && cfg_enable_q;
      in_sync_prev_q <= in_sync_q && cfg_enable_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pcs_hfh_rx_valid) begin
      in_data_q <= pcs_hfh_rx_data;
      in_z_q    <= pcs_hfh_rx_z;
      in_x_q    <= pcs_hfh_rx_x;
    end
  end

  // BF TRACKING
  logic                        bf_open_q;
  logic      [ BEAT_IDX_W-1:0] bf_beat_q;  // next beat index
  logic      [    CYCLE_W-1:0] bf_age_q;
  logic                        bf_good_q;
  logic                        bf_write_q;
  bf_stamp_t                   bf_info_q;
  logic                        stray_seen_q;
  logic                        start_wait_q;  // no BF start since the port became active
  logic                        have_prev_q;
  logic      [        Z_W-1:0] expect_z_q;
  logic      [        X_W-1:0] expect_x_q;
  logic      [ UL_BFCNT_W-1:0] next_count_q;
  logic      [  UL_RING_W-1:0] next_slot_q;
  logic      [RING_BYTE_W-1:0] next_base_q;
  logic      [RING_BYTE_W-1:0] chunk_ptr_q;  // ring byte of the next IQ byte
  logic      [      RFN_W-1:0] rfn_q;
  logic      [        Z_W-1:0] rfn_z_q;  // Z of the last BF start
  logic      [  RFN_LOW_W-1:0] bfn_low_q;
  logic      [        Z_W-1:0] bfn_low_z_q;
  logic                        bfn_low_valid_q;

  logic                        beat_start;
  logic                        beat_cont;
  logic                        beat_stray;
  logic                        short_close;
  logic                        timeout_close;
  logic                        sync_fall;
  logic                        continuity_ok;
  logic                        protect_ok;
  logic                        pick_protect_ok;
  logic                        read_protect_ok;
  logic                        intake_ok;
  logic                        start_write;
  logic      [ UL_BFCNT_W-1:0] pick_distance;
  logic      [ UL_BFCNT_W-1:0] read_distance;
  logic      [        Z_W-1:0] succ_z;
  logic      [        X_W-1:0] succ_x;
  logic      [      RFN_W-1:0] start_rfn;
  logic                        bfn_load;
  logic                        frame_step;
  logic      [  UL_RING_W-1:0] slot_after;
  logic                        slot_wrap;
  logic      [ BEAT_IDX_W-1:0] beat_idx;
  logic                        beat_last;
  logic                        beat_has_iq;
  logic                        beat_first_iq;
  logic                        beat_good;
  logic                        beat_write;
  logic      [RING_BYTE_W-1:0] beat_ptr;
  logic      [CHUNK_CNT_W-1:0] beat_bytes;
  logic      [            7:0] control_byte;

  assign beat_start = in_valid_q && in_start_q && port_active;

  // CONTROL WORD SPLIT
  assign fr_tn_cw_valid = beat_start;
  assign fr_tn_cw       = '{z: in_z_q, x: in_x_q, word: in_data_q[CW_WORD_W-1:0]};
  assign beat_cont = in_valid_q && !in_start_q && port_active && bf_open_q;
  assign beat_stray = in_valid_q && !in_start_q && port_active && !bf_open_q && !start_wait_q;
  assign short_close = beat_start && bf_open_q;
  assign timeout_close = bf_open_q && !beat_start && !beat_cont
                         && (bf_age_q == CYCLE_W'(BF_CYCLES - 1));
  // Turning the port off is not a loss of sync
  assign sync_fall = in_sync_prev_q && !in_sync_q && cfg_enable_q;
  assign control_byte = in_data_q[7:0];

  // Successor of this BF, X wraps into Z and Z wraps at 150
  always_comb begin
    succ_x = expect_x_q;
    succ_z = expect_z_q;
    if (in_x_q == X_W'(RING_BFS - 1)) begin
      succ_x = '0;
      succ_z = (in_z_q == Z_W'(Z_COUNT - 1)) ? '0 : in_z_q + Z_W'('d1);
    end else begin
      succ_x = in_x_q + X_W'('d1);
      succ_z = in_z_q;
    end
  end

  assign continuity_ok = !have_prev_q || ((in_z_q == expect_z_q) && (in_x_q == expect_x_q));
  // Picks still queued in the scheduler and messages in the demapper both hold their BFs
  assign pick_distance = next_count_q - sch_fr_protect_count;
  assign read_distance = next_count_q - dm_fr_protect_count;
  assign pick_protect_ok = !sch_fr_protect_valid || (pick_distance <= cfg_overrun_limit_q);
  assign read_protect_ok = !dm_fr_protect_valid || (read_distance <= cfg_overrun_limit_q);
  assign protect_ok = pick_protect_ok && read_protect_ok;
  assign intake_ok = !regs_ul_stop && !pb_busy;
  assign start_write = intake_ok && protect_ok;

  // Radio frame number of a starting BF
  assign bfn_load = bfn_low_valid_q && (in_x_q == X_W'('d192)) && (in_z_q == bfn_low_z_q);

  // A new radio frame begins at any BF start whose Z is below that of the start before, so a
  // lost Z=0, X=0 BF does not hold the number back. The Z is cleared with the port, so the
  // first start after an enable never steps.
  assign frame_step = (in_z_q < rfn_z_q);

  always_comb begin
    start_rfn = rfn_q;
    if (bfn_load) begin
      start_rfn = {control_byte[3:0], bfn_low_q};
    end else if (frame_step) begin
      start_rfn = rfn_q + RFN_W'('d1);
    end
  end

  assign slot_after = next_slot_q + UL_RING_W'('d1);
  assign slot_wrap  = (slot_after == cfg_ring_bfs_q);

  // Current beat of the open or starting BF
  always_comb begin
    beat_idx = beat_start ? '0 : bf_beat_q;
    beat_last = (beat_idx == cfg_mult_q - MULT_W'('d1));
    beat_has_iq = (beat_idx >= BEAT_IDX_W'(cfg_first_iq_beat_q));
    beat_first_iq = (beat_idx == BEAT_IDX_W'(cfg_first_iq_beat_q));
    beat_bytes = beat_first_iq ? CHUNK_CNT_W'('d16) - CHUNK_CNT_W'(cfg_first_iq_skip_q)
                               : CHUNK_CNT_W'('d16);
    beat_ptr = beat_start ? next_base_q : chunk_ptr_q;
    beat_good = beat_start ? (start_write && continuity_ok && in_sync_q)
                           : (bf_good_q && in_sync_q && !regs_ul_stop && !pb_busy);
    beat_write = beat_start ? start_write : (bf_write_q && intake_ok);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_open_q    <= 1'b0;
      bf_beat_q    <= '0;
      bf_age_q     <= '0;
      bf_good_q    <= 1'b0;
      bf_write_q   <= 1'b0;
      bf_info_q    <= '0;
      stray_seen_q <= 1'b0;
      start_wait_q <= 1'b1;
      have_prev_q  <= 1'b0;
      expect_z_q   <= '0;
      expect_x_q   <= '0;
      next_count_q <= '0;
      next_slot_q  <= '0;
      next_base_q  <= '0;
      chunk_ptr_q  <= '0;
    end else if (!port_active) begin
      bf_open_q    <= 1'b0;
      bf_beat_q    <= '0;
      bf_age_q     <= '0;
      bf_good_q    <= 1'b0;
      bf_write_q   <= 1'b0;
      stray_seen_q <= 1'b0;
      start_wait_q <= 1'b1;
      have_prev_q  <= 1'b0;
      next_count_q <= '0;
      next_slot_q  <= '0;
      next_base_q  <= '0;
      chunk_ptr_q  <= '0;
    end else begin
      if (beat_start) begin
        bf_open_q     <= !beat_last;
        bf_beat_q     <= BEAT_IDX_W'('d1);
        bf_age_q      <= '0;
        bf_good_q     <= beat_good;
        bf_write_q    <= beat_write;
        bf_info_q.rfn <= start_rfn[RFN_LOW_W-1:0];
        bf_info_q.z   <= in_z_q;
        bf_info_q.x   <= in_x_q;
        stray_seen_q  <= 1'b0;
        start_wait_q  <= 1'b0;
        have_prev_q   <= 1'b1;
        expect_z_q    <= succ_z;
        expect_x_q    <= succ_x;
        next_count_q  <= next_count_q + UL_BFCNT_W'('d1);
        next_slot_q   <= slot_wrap ? '0 : slot_after;
        next_base_q   <= slot_wrap ? '0 : next_base_q + RING_BYTE_W'(cfg_iq_bytes_q);
        chunk_ptr_q   <= next_base_q + (beat_has_iq ? RING_BYTE_W'(beat_bytes) : '0);
      end else if (beat_cont) begin
        bf_open_q  <= !beat_last;
        bf_beat_q  <= bf_beat_q + BEAT_IDX_W'('d1);
        bf_age_q   <= bf_age_q + CYCLE_W'('d1);
        bf_good_q  <= beat_good;
        bf_write_q <= beat_write;
        if (beat_has_iq) begin
          chunk_ptr_q <= chunk_ptr_q + RING_BYTE_W'(beat_bytes);
        end
      end else if (timeout_close) begin
        bf_open_q <= 1'b0;
      end else if (bf_open_q) begin
        bf_age_q   <= bf_age_q + CYCLE_W'('d1);
        bf_good_q  <= bf_good_q && in_sync_q && intake_ok;
        bf_write_q <= bf_write_q && intake_ok;
      end

      if (beat_stray) begin
        stray_seen_q <= 1'b1;
      end

      // A fall of sync is counted on its own, so the BF after it is not checked
      if (sync_fall) begin
        have_prev_q <= 1'b0;
      end
    end
  end

  // RADIO FRAME NUMBER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfn_q           <= '0;
      rfn_z_q         <= '0;
      bfn_low_q       <= '0;
      bfn_low_z_q     <= '0;
      bfn_low_valid_q <= 1'b0;
    end else if (!cfg_enable_q) begin
      rfn_q           <= '0;
      rfn_z_q         <= '0;
      bfn_low_valid_q <= 1'b0;
    end else begin
      if (in_valid_q && in_start_q) begin
        rfn_q   <= start_rfn;
        rfn_z_q <= in_z_q;
        if ((in_x_q == X_W'('d128)) && in_sync_q) begin
          bfn_low_q       <= control_byte;
          bfn_low_z_q     <= in_z_q;
          bfn_low_valid_q <= 1'b1;
        end else if (in_x_q == X_W'('d192)) begin
          bfn_low_valid_q <= 1'b0;
        end
      end
      if (sync_fall) begin
        bfn_low_valid_q <= 1'b0;
      end
    end
  end

  // The table flip follows the same radio frame starts as the number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_regs_rf_start <= 1'b0;
    end else begin
      fr_regs_rf_start <= cfg_enable_q && in_valid_q && in_start_q && frame_step;
    end
  end

  assign fr_regs_rfn = rfn_q;
  assign fr_regs_in_sync = in_sync_q;

  // CHUNK OF THE CURRENT BEAT
  // The beat is placed into its row in the cycle it is tracked, so the BF
  // closes in the cycle of its last row pushes.
  logic                        chunk_valid;
  logic                        chunk_last;
  logic                        chunk_write;
  logic      [CHUNK_CNT_W-1:0] chunk_bytes;
  logic      [RING_BYTE_W-1:0] chunk_ptr;
  logic      [     BEAT_W-1:0] chunk_data;
  logic      [            3:0] chunk_skip;  // W0 bytes left below the IQ bytes
  logic                        close_valid;
  logic                        close_good;
  bf_stamp_t                   close_info;
  logic                        beat_chunk;
  logic                        beat_close;

  assign beat_chunk = (beat_start || beat_cont) && beat_has_iq;
  assign beat_close = (beat_start || beat_cont) && beat_last;

  assign chunk_valid = beat_chunk;
  assign chunk_last = beat_close;
  assign chunk_write = beat_write;
  assign chunk_bytes = beat_bytes;
  assign chunk_ptr = beat_ptr;
  assign chunk_data = in_data_q;
  assign chunk_skip = beat_first_iq ? cfg_first_iq_skip_q : '0;
  assign close_valid = beat_close || short_close || timeout_close;

  // A BF cut short or left unfinished is closed as not good
  always_comb begin
    close_good = beat_good && !short_close && !timeout_close;
    close_info = bf_info_q;
    if (beat_start && !short_close) begin
      close_info.rfn = start_rfn[RFN_LOW_W-1:0];
      close_info.z   = in_z_q;
      close_info.x   = in_x_q;
    end
  end

  // ROW ASSEMBLY
  localparam int unsigned ROTATE_LEVELS = $clog2(BEAT_BYTES);

  logic         [               ROW_W-1:0] row_acc_q;
  logic         [          RING_ROW_W-1:0] row_acc_idx_q;
  logic                                    row_overflow_q;
  logic         [                     4:0] place_pos;
  logic         [          RING_ROW_W-1:0] place_row;
  logic         [                     5:0] place_end;
  logic                                    place_complete;
  logic         [               ROW_W-1:0] place_base;
  logic         [       ROTATE_LEVELS-1:0] place_turn;
  logic         [              BEAT_W-1:0] place_rotated;
  logic         [          BEAT_BYTES-1:0] chunk_mask;
  logic         [ROW_BYTES+BEAT_BYTES-1:0] place_mask;
  logic         [               ROW_W-1:0] place_low;  // chunk's own row
  logic         [              BEAT_W-1:0] place_high;  // spill into the next row
  logic         [               ROW_W-1:0] acc_next;
  logic         [          RING_ROW_W-1:0] acc_idx_next;
  logic                                    push_full;
  logic                                    push_flush;
  hfh_pool_wr_t                            push_first_row;
  hfh_pool_wr_t                            push_second_row;
  logic         [                     1:0] push_count;
  logic                                    push_fits;
  logic         [          RING_ROW_W-1:0] second_row;

  logic         [              BEAT_W-1:0] rotate_stage                           [ROTATE_LEVELS+1];

  assign place_pos = chunk_ptr[4:0];
  assign place_row = chunk_ptr[RING_BYTE_W-1:5];
  assign place_end = {1'b0, place_pos} + 6'(chunk_bytes);
  assign place_complete = place_end[5];

  // Bytes of another row are never carried into this one
  assign place_base = (place_row == row_acc_idx_q) ? row_acc_q : '0;

  // One byte rotation both drops the W0 bytes and places the chunk. Row byte b then holds chunk
  // byte (b - pos) mod 16 in either row, and the mask keeps only the chunk's own bytes.
  assign place_turn = place_pos[ROTATE_LEVELS-1:0] - chunk_skip;
  assign rotate_stage[0] = chunk_data;

  for (genvar level = 0; level < ROTATE_LEVELS; level++) begin : g_rotate
    localparam int unsigned STEP = 8 << level;

    assign rotate_stage[level+1] = place_turn[level]
        ? {rotate_stage[level][BEAT_W-STEP-1:0], rotate_stage[level][BEAT_W-1-:STEP]}
        : rotate_stage[level];
  end

  assign place_rotated = rotate_stage[ROTATE_LEVELS];
  assign chunk_mask = ~({BEAT_BYTES{1'b1}} << chunk_bytes);
  assign place_mask = (ROW_BYTES + BEAT_BYTES)'(chunk_mask) << place_pos;

  always_comb begin
    for (int unsigned b = 0; b < ROW_BYTES; b++) begin
      if (place_mask[b]) begin
        place_low[8*b+:8] = place_rotated[8*(b%BEAT_BYTES)+:8];
      end else begin
        place_low[8*b+:8] = place_base[8*b+:8];
      end
    end
    for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
      if (place_mask[ROW_BYTES+b]) begin
        place_high[8*b+:8] = place_rotated[8*b+:8];
      end else begin
        place_high[8*b+:8] = 8'h00;
      end
    end
  end

  assign acc_next = place_complete ? ROW_W'(place_high) : place_low;
  assign acc_idx_next = place_complete ? place_row + RING_ROW_W'('d1) : place_row;
  assign second_row = place_row + RING_ROW_W'('d1);

  assign push_full = chunk_valid && chunk_write && place_complete;
  assign push_flush = chunk_valid && chunk_write && chunk_last && (place_end[4:0] != '0);

  // The first row of a cycle is always the chunk's own row, whether full or flushed. A second row
  // is the flushed next row after a full one.
  always_comb begin
    push_first_row.addr.page  = cfg_ring_base_q + PAGE_W'(place_row[RING_ROW_W-1:3]);
    push_first_row.addr.row   = place_row[2:0];
    push_first_row.data       = place_low;
    push_second_row.addr.page = cfg_ring_base_q + PAGE_W'(second_row[RING_ROW_W-1:3]);
    push_second_row.addr.row  = second_row[2:0];
    push_second_row.data      = ROW_W'(place_high);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_acc_idx_q <= '1;
    end else if (chunk_valid) begin
      row_acc_idx_q <= acc_idx_next;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_valid) begin
      row_acc_q <= acc_next;
    end
  end

  // ROW FIFO
  localparam int unsigned ROW_PTR_W = $clog2(ROW_FIFO_DEPTH);

  if ((ROW_FIFO_DEPTH < 2) || (ROW_FIFO_DEPTH != (1 << ROW_PTR_W))) begin : g_depth_check
    $error("ROW_FIFO_DEPTH must be a power of two from 2");
  end

  hfh_pool_wr_t                      row_fifo_q      [ROW_FIFO_DEPTH];
  logic         [     ROW_PTR_W-1:0] row_wr_ptr_q;
  logic         [     ROW_PTR_W-1:0] row_rd_ptr_q;
  logic         [       ROW_PTR_W:0] row_count_q;
  logic                              row_pop;
  logic         [       ROW_PTR_W:0] row_free;
  logic         [               1:0] push_wanted;
  logic         [         TAG_W-1:0] push_total_q;
  logic         [         TAG_W-1:0] push_total_next;
  logic         [         TAG_W-1:0] done_total_q;
  logic         [     ROW_PTR_W-1:0] row_second_ptr;
  hfh_pool_wr_t [               1:0] row_half_data;
  logic         [ROW_FIFO_DEPTH-1:0] row_slot_write;

  assign push_wanted = 2'(push_full) + 2'(push_flush);
  assign row_pop = fr_pb_wr_valid && pb_fr_wr_ready;
  assign row_free = (ROW_PTR_W + 1)'(ROW_FIFO_DEPTH) - row_count_q;

  // A full FIFO drops the rows and the BF is reported not good
  assign push_fits = (row_free >= (ROW_PTR_W + 1)'(push_wanted));
  assign push_count = push_fits ? push_wanted : 2'd0;
  assign push_total_next = push_total_q + TAG_W'(push_count);

  // The two rows of a cycle go to consecutive slots, so even and odd slots each take one write
  // bus and no slot needs a choice of its own.
  always_comb begin
    row_second_ptr = row_wr_ptr_q + ROW_PTR_W'('d1);
    for (int unsigned half = 0; half < 2; half++) begin
      row_half_data[half] = (row_wr_ptr_q[0] == half[0]) ? push_first_row : push_second_row;
    end
    for (int unsigned slot = 0; slot < ROW_FIFO_DEPTH; slot++) begin
      row_slot_write[slot] = push_fits && (((row_wr_ptr_q == ROW_PTR_W'(slot)) && (push_wanted != '0))
                             || ((row_second_ptr == ROW_PTR_W'(slot)) && (push_wanted == 2'd2)));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < ROW_FIFO_DEPTH; slot++) begin
      if (row_slot_write[slot]) begin
        row_fifo_q[slot] <= row_half_data[slot%2];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_wr_ptr_q   <= '0;
      row_rd_ptr_q   <= '0;
      row_count_q    <= '0;
      push_total_q   <= '0;
      done_total_q   <= '0;
      row_overflow_q <= 1'b0;
    end else begin
      row_wr_ptr_q <= row_wr_ptr_q + ROW_PTR_W'(push_full && push_fits) + ROW_PTR_W'(push_flush && push_fits);
      row_rd_ptr_q <= row_rd_ptr_q + ROW_PTR_W'(row_pop);
      row_count_q <= row_count_q + (ROW_PTR_W + 1)'(push_count) - (ROW_PTR_W + 1)'(row_pop);
      push_total_q <= push_total_next;
      if (pb_fr_wr_done) begin
        done_total_q <= done_total_q + TAG_W'('d1);
      end
      if (close_valid) begin
        row_overflow_q <= 1'b0;
      end else if (!push_fits) begin
        row_overflow_q <= 1'b1;
      end
    end
  end

  assign fr_pb_wr_valid = (row_count_q != '0);
  assign fr_pb_wr = row_fifo_q[row_rd_ptr_q];

  // BF DONE QUEUE
  // Slot and BF count are left out because BFs close in the order they start, so the
  // queue output counts them again.
  // The scheduler's tick is taken as the BF closes, one cycle after its last beat, because
  // two resynchronizing pulses can begin local BFs before its rows are written.
  typedef struct packed {
    logic [TAG_W-1:0]      tag;    // write count that completes the BF
    logic                  good;
    bf_stamp_t             stamp;
    logic [UL_STAMP_W-1:0] tick;
  } done_entry_t;

  localparam int unsigned DONE_PTR_W = $clog2(DONE_FIFO_DEPTH);

  done_entry_t                  done_fifo_q     [DONE_FIFO_DEPTH];
  logic        [DONE_PTR_W-1:0] done_wr_ptr_q;
  logic        [DONE_PTR_W-1:0] done_rd_ptr_q;
  logic        [  DONE_PTR_W:0] done_count_q;
  done_entry_t                  done_push_entry;
  done_entry_t                  done_head;
  logic                         done_push;
  logic                         done_pop;
  logic        [     TAG_W-1:0] done_distance;
  logic                         overflow_now;

  logic        [UL_BFCNT_W-1:0] head_count_q;
  logic        [ UL_RING_W-1:0] head_slot_q;
  logic        [ UL_RING_W-1:0] head_slot_after;

  assign overflow_now = !push_fits || row_overflow_q;
  assign done_push = close_valid && port_active;

  always_comb begin
    done_push_entry.tag   = push_total_next;
    done_push_entry.good  = close_good && !overflow_now && !pb_busy;
    done_push_entry.stamp = close_info;
    done_push_entry.tick  = sch_fr_tick;
  end

  assign done_head = done_fifo_q[done_rd_ptr_q];
  assign done_distance = done_total_q - done_head.tag;
  assign done_pop = (done_count_q != '0) && !done_distance[TAG_W-1];
  assign head_slot_after = head_slot_q + UL_RING_W'('d1);

  always_ff @(posedge clk) begin
    if (done_push) begin
      done_fifo_q[done_wr_ptr_q] <= done_push_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wr_ptr_q <= '0;
      done_rd_ptr_q <= '0;
      done_count_q  <= '0;
      head_count_q  <= '0;
      head_slot_q   <= '0;
    end else if (!port_active) begin
      done_wr_ptr_q <= '0;
      done_rd_ptr_q <= '0;
      done_count_q  <= '0;
      head_count_q  <= '0;
      head_slot_q   <= '0;
    end else begin
      done_wr_ptr_q <= done_wr_ptr_q + DONE_PTR_W'(done_push);
      done_rd_ptr_q <= done_rd_ptr_q + DONE_PTR_W'(done_pop);
      done_count_q  <= done_count_q + (DONE_PTR_W + 1)'(done_push) - (DONE_PTR_W + 1)'(done_pop);
      if (done_pop) begin
        head_count_q <= head_count_q + UL_BFCNT_W'('d1);
        head_slot_q  <= (head_slot_after == cfg_ring_bfs_q) ? '0 : head_slot_after;
      end
    end
  end

  // SCHEDULER OUTPUTS
  assign fr_sch_next_count = next_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_sch_bf_done_valid <= 1'b0;
      fr_sch_bf_done       <= '0;
      fr_sch_ring_good     <= '0;
    end else if (!port_active) begin
      fr_sch_bf_done_valid <= 1'b0;
      fr_sch_ring_good     <= '0;
    end else begin
      fr_sch_bf_done_valid <= done_pop;
      if (done_pop) begin
        fr_sch_bf_done.port     <= PORT_W'(PORT);
        fr_sch_bf_done.good     <= done_head.good;
        fr_sch_bf_done.ring_idx <= head_slot_q;
        fr_sch_bf_done.bf_count <= head_count_q;
        fr_sch_bf_done.rfn      <= done_head.stamp.rfn;
        fr_sch_bf_done.z        <= done_head.stamp.z;
        fr_sch_bf_done.x        <= done_head.stamp.x;
        fr_sch_bf_done.stamp    <= done_head.tick;
        if (done_head.good) begin
          fr_sch_ring_good[head_slot_q] <= 1'b1;
        end
      end
      if (beat_start) begin
        fr_sch_ring_good[next_slot_q] <= 1'b0;
      end
    end
  end

  // FAULT EVENTS
  logic [EVT_CNT_W-1:0] evt_sync_q;
  logic [EVT_CNT_W-1:0] evt_seq_q;
  logic [EVT_CNT_W-1:0] evt_overrun_q;
  logic                 evt_seq_now;
  logic                 evt_overrun_now;
  logic                 send_sync;
  logic                 send_seq;
  logic                 send_overrun;

  assign evt_seq_now = (beat_start && !continuity_ok) || short_close || timeout_close
                       || (beat_stray && !stray_seen_q);
  assign evt_overrun_now = (beat_start && intake_ok && !protect_ok)
                           || (chunk_valid && chunk_write && !push_fits);
  assign send_sync = (evt_sync_q != '0);
  assign send_seq = !send_sync && (evt_seq_q != '0);
  assign send_overrun = !send_sync && !send_seq && (evt_overrun_q != '0);

  function automatic logic [EVT_CNT_W-1:0] evt_next(input logic [EVT_CNT_W-1:0] count,
                                                    input logic add, input logic sub);
    logic [EVT_CNT_W-1:0] value;
    value = count - EVT_CNT_W'(sub);
    if (add && (value != '1)) begin
      value = value + EVT_CNT_W'('d1);
    end
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_sync_q    <= '0;
      evt_seq_q     <= '0;
      evt_overrun_q <= '0;
      fr_regs_evt   <= '0;
    end else begin
      evt_sync_q        <= evt_next(evt_sync_q, sync_fall, send_sync);
      evt_seq_q         <= evt_next(evt_seq_q, evt_seq_now, send_seq);
      evt_overrun_q     <= evt_next(evt_overrun_q, evt_overrun_now, send_overrun);
      fr_regs_evt.valid <= send_sync || send_seq || send_overrun;
      fr_regs_evt.id    <= send_sync ? EVT_SYNC_LOSS : (send_seq ? EVT_SEQUENCE : EVT_OVERRUN);
    end
  end

endmodule
