// Local CPRI time and the delayed BF numbering of each transmit port.
module hfh_timing
  import hfh_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,

  // TIMING UNIT
  input  logic                            tu_hfh_rf_start,
  input  logic [RFN_W-1:0]                tu_hfh_rfn,

  // CONFIGURATION
  input  hfh_port_cfg_t  [NUM_PORTS-1:0]  regs_port_cfg,

  // TIME
  output hfh_time_t                       tim_local_time,
  output hfh_port_time_t [NUM_PORTS-1:0]  tim_tx_port_time,
  output logic           [NUM_PORTS-1:0]  tim_tx_renumber,
  output hfh_global_evt_t                 tim_regs_evt
);

  // A port's new numbering is computed for the cycle ALIGN_LEAD cycles after the trigger,
  // which leaves room for the shift-subtract division by 87.
  localparam int unsigned ALIGN_LEAD = 32;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned POS_W = RF_CYCLE_W;
  localparam int unsigned RAW_W = POS_W + 2;
  localparam int unsigned REM_W = CYCLE_W + 1;
  localparam int unsigned DIVIDE_FIRST = 2;

  function automatic hfh_time_t time_advance(input hfh_time_t now);
    time_advance = now;
    if (now.cycle != CYCLE_W'(BF_CYCLES - 1)) begin
      time_advance.cycle = now.cycle + CYCLE_W'(1'b1);
    end else begin
      time_advance.cycle = '0;
      time_advance.x     = now.x + X_W'(1'b1);
      if (now.x == '1) begin
        if (now.z == Z_W'(Z_COUNT - 1)) begin
          time_advance.z   = '0;
          time_advance.rfn = now.rfn + RFN_W'(1'b1);
        end else begin
          time_advance.z = now.z + Z_W'(1'b1);
        end
      end
    end
  endfunction

  // LOCAL TIME
  hfh_time_t        local_q;
  logic [POS_W-1:0] local_pos_q;  // cycles since the local radio frame start
  logic             locked_q;
  logic             on_schedule;
  logic             align_all_q;

  assign on_schedule = locked_q && (local_q.rfn == tu_hfh_rfn) && (local_q.z == '0)
                    && (local_q.x == '0) && (local_q.cycle == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_q      <= '0;
      local_pos_q  <= '0;
      locked_q     <= 1'b0;
      align_all_q  <= 1'b0;
      tim_regs_evt <= '0;
    end else begin
      align_all_q  <= 1'b0;
      tim_regs_evt <= '0;
      if (tu_hfh_rf_start && !on_schedule) begin
        local_q.rfn   <= tu_hfh_rfn;
        local_q.z     <= '0;
        local_q.x     <= '0;
        local_q.cycle <= CYCLE_W'(1'b1);
        local_pos_q   <= POS_W'(1'b1);
        locked_q      <= 1'b1;
        align_all_q   <= 1'b1;
        if (locked_q) begin
          tim_regs_evt.valid <= 1'b1;
          tim_regs_evt.id    <= GCNT_TIMING_RESYNC;
        end
      end else if (locked_q) begin
        local_q <= time_advance(local_q);
        if (local_pos_q == POS_W'(RF_CYCLES - 1)) begin
          local_pos_q <= '0;
        end else begin
          local_pos_q <= local_pos_q + POS_W'(1'b1);
        end
      end
    end
  end

  assign tim_local_time = local_q;

  // TRANSMIT PORTS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [TX_OFFSET_W-1:0] offset_q;
    logic                   align_trigger;
    logic                   align_busy_q;
    logic [STEP_W-1:0]      align_step_q;
    logic [RAW_W-1:0]       align_raw_q;    // port position, may be off by one radio frame
    logic [RFN_W-1:0]       align_rfn_q;
    logic [POS_W-1:0]       dividend_q;
    logic [CYCLE_W-1:0]     remainder_q;
    logic [BFPOS_W-1:0]     quotient_q;
    logic                   running_q;
    hfh_time_t              port_q;
    hfh_time_t              port_next;
    hfh_time_t              port_load;
    logic [REM_W-1:0]       remainder_shift;
    logic [MULT_W-1:0]      mult;
    logic [MULT_W-1:0]      beats_left_q;   // beats of the BF under way after this cycle
    logic [MULT_W-1:0]      beats_left_next;
    logic                   numbering_start;
    logic                   load;
    logic                   jump;
    logic                   load_withheld;  // first start of the loaded numbering falls in the beats
    logic                   renumber_held_q;

    assign align_trigger = align_all_q
                        || (locked_q && (regs_port_cfg[port].tx_offset != offset_q));
    assign port_next = time_advance(port_q);
    assign remainder_shift = {remainder_q, dividend_q[POS_W-1]};

    always_comb begin
      port_load.rfn   = align_rfn_q;
      port_load.z     = quotient_q[BFPOS_W-1:X_W];
      port_load.x     = quotient_q[X_W-1:0];
      port_load.cycle = remainder_q;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offset_q <= '0;
      end else begin
        offset_q <= regs_port_cfg[port].tx_offset;
      end
    end

    // ALIGNMENT
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        align_busy_q <= 1'b0;
        align_step_q <= '0;
        align_raw_q  <= '0;
        align_rfn_q  <= '0;
        dividend_q   <= '0;
        remainder_q  <= '0;
        quotient_q   <= '0;
      end else if (align_trigger) begin
        align_busy_q <= 1'b1;
        align_step_q <= STEP_W'(1'b1);
        align_raw_q  <= RAW_W'(local_pos_q) + RAW_W'(ALIGN_LEAD)
                      - RAW_W'(regs_port_cfg[port].tx_offset);
        align_rfn_q  <= local_q.rfn;
      end else if (align_busy_q) begin
        align_step_q <= align_step_q + STEP_W'(1'b1);
        if (align_step_q == STEP_W'(1'b1)) begin
          remainder_q <= '0;
          quotient_q  <= '0;
          if (align_raw_q[RAW_W-1]) begin
            dividend_q  <= POS_W'(align_raw_q + RAW_W'(RF_CYCLES));
            align_rfn_q <= align_rfn_q - RFN_W'(1'b1);
          end else if (align_raw_q >= RAW_W'(RF_CYCLES)) begin
            dividend_q  <= POS_W'(align_raw_q - RAW_W'(RF_CYCLES));
            align_rfn_q <= align_rfn_q + RFN_W'(1'b1);
          end else begin
            dividend_q <= POS_W'(align_raw_q);
          end
        end else if (align_step_q < STEP_W'(DIVIDE_FIRST + POS_W)) begin
          dividend_q <= dividend_q << 1;
          if (remainder_shift >= REM_W'(BF_CYCLES)) begin
            remainder_q <= CYCLE_W'(remainder_shift - REM_W'(BF_CYCLES));
            quotient_q  <= {quotient_q[BFPOS_W-2:0], 1'b1};
          end else begin
            remainder_q <= CYCLE_W'(remainder_shift);
            quotient_q  <= {quotient_q[BFPOS_W-2:0], 1'b0};
          end
        end else if (align_step_q == STEP_W'(ALIGN_LEAD - 1)) begin
          align_busy_q <= 1'b0;
        end
      end
    end

    // PORT NUMBERING
    // A jump whose first BF start is withheld is announced in the cycle of that
    // start instead. Every unit then sees the next BF start begin the BF after
    // the one the renumbering gives, which the playout's play position and the
    // parser's late check rely on.
    assign load = align_busy_q && !align_trigger && (align_step_q == STEP_W'(ALIGN_LEAD - 1));
    assign jump = running_q && (port_load != port_next);
    assign load_withheld = (port_load.cycle != '0)
                        && ((REM_W'(beats_left_next) + REM_W'(port_load.cycle))
                            > REM_W'(BF_CYCLES));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        running_q             <= 1'b0;
        port_q                <= '0;
        tim_tx_renumber[port] <= 1'b0;
        renumber_held_q       <= 1'b0;
      end else begin
        tim_tx_renumber[port] <= 1'b0;
        if (load) begin
          running_q <= 1'b1;
          port_q    <= port_load;
        end else if (running_q) begin
          port_q <= port_next;
        end

        if (load && jump) begin
          tim_tx_renumber[port] <= !load_withheld;
          renumber_held_q       <= load_withheld;
        end else if (renumber_held_q && (port_next.cycle == '0)) begin
          tim_tx_renumber[port] <= 1'b1;
          renumber_held_q       <= 1'b0;
        end
      end
    end

    // BF START
    // A jump can bring the new numbering's first BF start into the m beats of
    // the BF under way. That start is withheld for every unit, because the
    // mapper must finish the BF it is sending.
    assign mult = option_mult(regs_port_cfg[port].option);
    assign numbering_start = running_q && (port_q.cycle == '0);

    always_comb begin
      if (tim_tx_port_time[port].bf_start) begin
        beats_left_next = (mult != '0) ? mult - 1'b1 : '0;
      end else if (beats_left_q != '0) begin
        beats_left_next = beats_left_q - 1'b1;
      end else begin
        beats_left_next = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_left_q <= '0;
      end else if (tim_tx_port_time[port].bf_start || (beats_left_q != '0)) begin
        beats_left_q <= beats_left_next;
      end
    end

    assign tim_tx_port_time[port].bf_start = numbering_start && (beats_left_q == '0);
    assign tim_tx_port_time[port].rfn      = port_q.rfn;
    assign tim_tx_port_time[port].z        = port_q.z;
    assign tim_tx_port_time[port].x        = port_q.x;
  end

endmodule
