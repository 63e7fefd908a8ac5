module tb;
  import hfh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned NUM_FLOW_EVT = 8;
  localparam int unsigned NUM_GLOBAL_EVT = 12;
  localparam int unsigned GLOBAL_IDS = 128;  // every value of the 7-bit counter ID
  localparam int unsigned HISTORY = 128;
  localparam int unsigned READ_LAG = 100;  // bound on event-to-count delay
  localparam int unsigned CNT_ENTRIES = NUM_FLOWS * NUM_FLOW_CNT;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT SIGNALS
  logic                                         psel = 1'b0;
  logic                                         penable = 1'b0;
  logic                                         pwrite = 1'b0;
  logic [APB_ADDR_W-1:0]                        paddr = '0;
  logic [APB_DATA_W-1:0]                        pwdata = '0;
  logic [APB_DATA_W-1:0]                        prdata;
  logic                                         pready;
  logic                                         pslverr;
  bit                                           to_minimal = 1'b0;  // APB goes to dut_minimal
  logic                                         irq;
  hfh_eth_cfg_t                                 eth_cfg;
  hfh_port_cfg_t    [NUM_PORTS-1:0]             port_cfg;
  hfh_cw_cfg_t      [NUM_PORTS-1:0]             cw_cfg;
  hfh_cw_cfg_t      [NUM_PORTS-1:0]             minimal_cw_cfg;
  hfh_table_sel_t   [NUM_PORTS-1:0]             ul_table_sel;
  hfh_table_range_t [1:0][NUM_PORTS-1:0]        dl_range;
  hfh_table_sel_t   [NUM_PORTS-1:0]             dl_table_sel;
  logic                                         ul_stop;
  logic                                         ul_clear;
  logic                                         dl_clear;
  logic                                         pick_queued = 1'b0;
  logic                                         dm_idle = 1'b1;
  logic                                         desc_valid = 1'b0;
  logic                                         pk_idle = 1'b0;
  logic                                         pb_busy = 1'b0;
  logic             [NUM_FLOWS-1:0]             pb_flow_busy = '0;
  logic             [PAGE_W:0]                  pb_free_pages = 11'd889;
  logic             [NUM_PORTS-1:0]             fr_rf_start = '0;
  logic             [NUM_PORTS-1:0][RFN_W-1:0]  fr_rfn = '0;
  logic             [NUM_PORTS-1:0]             fr_in_sync = '0;
  hfh_port_time_t   [NUM_PORTS-1:0]             tx_time = '0;
  hfh_flow_evt_t    [NUM_FLOW_EVT-1:0]          flow_evt = '0;
  logic             [NUM_FLOW_EVT-1:0]          flow_evt_ready;
  hfh_global_evt_t  [NUM_GLOBAL_EVT-1:0]        global_evt = '0;

  // FLOW READ PORTS
  hfh_ul_flow_ctl_t    [NUM_FLOWS-1:0]                  ul_flow_ctl;
  logic                [UL_FMT_READERS-1:0]             ul_fmt_req = '0;
  logic                [UL_FMT_READERS-1:0][FLOW_W-1:0] ul_fmt_flow = '0;
  hfh_ul_flow_fmt_t    [UL_FMT_READERS-1:0]             ul_fmt;
  logic                                                 ul_offset_req = 1'b0;
  logic                                                 ul_offset_copy = 1'b0;
  logic                [FLOW_W-1:0]                     ul_offset_flow = '0;
  hfh_ul_flow_offset_t                                  ul_offset;
  hfh_dl_flow_ctl_t    [NUM_FLOWS-1:0]                  dl_flow_ctl;
  logic                [DL_FMT_READERS-1:0]             dl_fmt_req = '0;
  logic                [DL_FMT_READERS-1:0][FLOW_W-1:0] dl_fmt_flow = '0;
  hfh_dl_flow_fmt_t    [DL_FMT_READERS-1:0]             dl_fmt;
  logic                [NUM_FLOWS-1:0][MAP_W-1:0]       dl_map_base;
  logic                                                 pl_table_req = 1'b0;
  logic                                                 pl_table_copy = 1'b0;
  logic                [TABLE_IDX_W-1:0]                pl_table_index = '0;
  hfh_table_entry_t                                     pl_table_entry;

  logic [APB_DATA_W-1:0]                        full_prdata;
  logic                                         full_pready;
  logic                                         full_pslverr;
  logic [APB_DATA_W-1:0]                        minimal_prdata;
  logic                                         minimal_pready;
  logic                                         minimal_pslverr;

  assign prdata  = to_minimal ? minimal_prdata : full_prdata;
  assign pready  = to_minimal ? minimal_pready : full_pready;
  assign pslverr = to_minimal ? minimal_pslverr : full_pslverr;

  hfh_regs #(
    .COMPRESSION (1'b1),
    .CW_TUNNEL   (1'b1)
  ) dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_hfh_psel        (psel && !to_minimal),
    .apb_hfh_penable     (penable),
    .apb_hfh_pwrite      (pwrite),
    .apb_hfh_paddr       (paddr),
    .apb_hfh_pwdata      (pwdata),
    .hfh_apb_prdata      (full_prdata),
    .hfh_apb_pready      (full_pready),
    .hfh_apb_pslverr     (full_pslverr),
    .hfh_irq             (irq),
    .regs_eth_cfg        (eth_cfg),
    .regs_port_cfg       (port_cfg),
    .regs_cw_cfg         (cw_cfg),
    .regs_ul_table_sel   (ul_table_sel),
    .regs_dl_range       (dl_range),
    .regs_dl_table_sel   (dl_table_sel),
    .regs_ul_flow_ctl        (ul_flow_ctl),
    .sch_regs_ul_fmt_req     (ul_fmt_req),
    .sch_regs_ul_fmt_flow    (ul_fmt_flow),
    .regs_sch_ul_fmt         (ul_fmt),
    .sch_regs_ul_offset_req  (ul_offset_req),
    .sch_regs_ul_offset_copy (ul_offset_copy),
    .sch_regs_ul_offset_flow (ul_offset_flow),
    .regs_sch_ul_offset      (ul_offset),
    .regs_dl_flow_ctl        (dl_flow_ctl),
    .dl_regs_fmt_req         (dl_fmt_req),
    .dl_regs_fmt_flow        (dl_fmt_flow),
    .regs_dl_fmt             (dl_fmt),
    .regs_dl_map_base        (dl_map_base),
    .pl_regs_table_req       (pl_table_req),
    .pl_regs_table_copy      (pl_table_copy),
    .pl_regs_table_index     (pl_table_index),
    .regs_pl_table_entry     (pl_table_entry),
    .regs_ul_stop        (ul_stop),
    .regs_ul_clear       (ul_clear),
    .regs_dl_clear       (dl_clear),
    .sch_regs_pick_valid (pick_queued),
    .dm_regs_idle        (dm_idle),
    .dm_regs_desc_valid  (desc_valid),
    .pk_regs_idle        (pk_idle),
    .pb_regs_busy        (pb_busy),
    .pb_regs_flow_busy   (pb_flow_busy),
    .pb_regs_free_pages  (pb_free_pages),
    .fr_regs_rf_start    (fr_rf_start),
    .fr_regs_rfn         (fr_rfn),
    .fr_regs_in_sync     (fr_in_sync),
    .tim_tx_port_time    (tx_time),
    .flow_evt            (flow_evt),
    .regs_flow_evt_ready (flow_evt_ready),
    .global_evt          (global_evt)
  );

  // A build without compression and tunnel, reached through to_minimal
  /* verilator lint_off PINCONNECTEMPTY */
  hfh_regs #(
    .COMPRESSION (1'b0),
    .CW_TUNNEL   (1'b0)
  ) dut_minimal (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_hfh_psel        (psel && to_minimal),
    .apb_hfh_penable     (penable),
    .apb_hfh_pwrite      (pwrite),
    .apb_hfh_paddr       (paddr),
    .apb_hfh_pwdata      (pwdata),
    .hfh_apb_prdata      (minimal_prdata),
    .hfh_apb_pready      (minimal_pready),
    .hfh_apb_pslverr     (minimal_pslverr),
    .hfh_irq             (),
    .regs_eth_cfg        (),
    .regs_port_cfg       (),
    .regs_cw_cfg         (minimal_cw_cfg),
    .regs_ul_table_sel   (),
    .regs_dl_range       (),
    .regs_dl_table_sel   (),
    .regs_ul_flow_ctl        (),
    .sch_regs_ul_fmt_req     ('0),
    .sch_regs_ul_fmt_flow    ('0),
    .regs_sch_ul_fmt         (),
    .sch_regs_ul_offset_req  (1'b0),
    .sch_regs_ul_offset_copy (1'b0),
    .sch_regs_ul_offset_flow ('0),
    .regs_sch_ul_offset      (),
    .regs_dl_flow_ctl        (),
    .dl_regs_fmt_req         ('0),
    .dl_regs_fmt_flow        ('0),
    .regs_dl_fmt             (),
    .regs_dl_map_base        (),
    .pl_regs_table_req       (1'b0),
    .pl_regs_table_copy      (1'b0),
    .pl_regs_table_index     ('0),
    .regs_pl_table_entry     (),
    .regs_ul_stop        (),
    .regs_ul_clear       (),
    .regs_dl_clear       (),
    .sch_regs_pick_valid (1'b0),
    .dm_regs_idle        (1'b1),
    .dm_regs_desc_valid  (1'b0),
    .pk_regs_idle        (1'b0),
    .pb_regs_busy        (1'b0),
    .pb_regs_flow_busy   ('0),
    .pb_regs_free_pages  (pb_free_pages),
    .fr_regs_rf_start    ('0),
    .fr_regs_rfn         ('0),
    .fr_regs_in_sync     ('0),
    .tim_tx_port_time    ('0),
    .flow_evt            ('0),
    .regs_flow_evt_ready (),
    .global_evt          ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TEST STATE
  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  task automatic expect_eq(input string what, input longint seen, input longint expected);
    if (seen != expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // REGISTER HEADER
  // Addresses and fields come only from the C header, so any drift between it and the RTL fails.
  int unsigned header [string];

  task automatic load_header();
    int    fd;
    string path;
    string line;
    string name;
    string value;
    int unsigned number;

    fd = 0;
    path = "sw/hfh_regs.h";
    for (int up = 0; up < 12 && fd == 0; up++) begin
      fd = $fopen(path, "r");
      if (fd == 0) path = {"../", path};
    end
    if (fd == 0) begin
      fail("cannot find sw/hfh_regs.h");
      return;
    end
    while (!$feof(fd)) begin
      void'($fgets(line, fd));
      if ($sscanf(line, "#define %s %s", name, value) != 2) continue;
      if (value.len() < 2 || value[0] < "0" || value[0] > "9") continue;
      if (value[value.len()-1] == "u") value = value.substr(0, value.len() - 2);
      if (value.len() > 2 && value[1] == "x") begin
        void'($sscanf(value.substr(2, value.len() - 1), "%h", number));
      end else begin
        void'($sscanf(value, "%d", number));
      end
      header[name] = number;
    end
    $fclose(fd);
  endtask

  // The lookup is a class method, which stays out of line. Verilator inlines a
  // module function at every call, which for two thousand lookups gives a test
  // coroutine of about 130,000 lines of C++.
  class header_lookup;
    static function int unsigned value(input string name);
      if (!header.exists(name)) begin
        errors++;
        $display("ERROR: header lacks %s", name);
        return 0;
      end
      return header[name];
    endfunction
  endclass

  function automatic int unsigned h(input string name);
    return header_lookup::value(name);
  endfunction

  function automatic logic [15:0] port_reg(input int port, input string offset);
    return 16'(h("HFH_PORT_BASE") + h("HFH_PORT_STRIDE") * port + h(offset));
  endfunction

  function automatic logic [15:0] flow_reg(input bit downlink, input int flow, input string offset);
    return 16'(h(downlink ? "HFH_DL_FLOW_BASE" : "HFH_UL_FLOW_BASE")
               + h("HFH_FLOW_STRIDE") * flow + h(offset));
  endfunction

  function automatic logic [15:0] entry_reg(input bit downlink, input int copy, input int index);
    return 16'(h(downlink ? "HFH_DL_TABLE_BASE" : "HFH_UL_TABLE_BASE")
               + h("HFH_TABLE_COPY_STRIDE") * copy + h("HFH_TABLE_ENTRY_OFFSET") + 4 * index);
  endfunction

  function automatic logic [15:0] range_reg(input bit downlink, input int copy, input int port);
    return 16'(h(downlink ? "HFH_DL_TABLE_BASE" : "HFH_UL_TABLE_BASE")
               + h("HFH_TABLE_COPY_STRIDE") * copy + h("HFH_TABLE_RANGE_OFFSET") + 4 * port);
  endfunction

  function automatic logic [15:0] flow_cnt_reg(input int flow, input int id);
    return 16'(h("HFH_FLOW_CNT_BASE") + h("HFH_FLOW_CNT_STRIDE") * flow + 4 * id);
  endfunction

  // Control-word counters use their own address map, the other IDs the global one.
  function automatic logic [15:0] global_cnt_reg(input int id);
    if (id >= GCNT_CW_BASE) begin
      return cw_cnt_reg((id - GCNT_CW_BASE) / 16, (id - GCNT_CW_BASE) % 16);
    end
    return 16'(h("HFH_GLOBAL_CNT_BASE") + 4 * id);
  endfunction

  function automatic logic [15:0] cw_cnt_reg(input int port, input int kind);
    return 16'(h("HFH_CW_CNT_BASE") + h("HFH_CW_CNT_STRIDE") * port + 4 * kind);
  endfunction

  function automatic logic [15:0] cw_reg(input int port, input string offset);
    return 16'(h("HFH_CW_BASE") + h("HFH_CW_STRIDE") * port + h(offset));
  endfunction

  function automatic int unsigned field(input int unsigned value, input string name);
    return (value & h({name, "_MASK"})) >> h({name, "_SHIFT"});
  endfunction

  function automatic int unsigned place(input int unsigned value, input string name);
    return (value << h({name, "_SHIFT"})) & h({name, "_MASK"});
  endfunction

  // APB DRIVER
  int clear_cycle = -1;
  int unsigned last_access = 0;  // first access cycle of the latest transfer

  // One driver process serves every transfer, which keeps the inlined call sites small.
  bit          request_write;
  logic [15:0] request_addr;
  logic [31:0] request_wdata;
  logic [31:0] response_data;
  bit          response_error;
  int unsigned response_waits;  // access cycles up to and including the one with PREADY
  event        request_event;
  event        response_event;

  initial begin
    forever begin
      int unsigned waits;
      @(request_event);
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = request_write;
      paddr   = request_addr;
      pwdata  = request_wdata;
      @(negedge clk);
      penable = 1'b1;
      last_access = cycle;
      if (request_write && request_addr == 16'(h("HFH_CTRL"))
          && (request_wdata & h("HFH_CTRL_CNT_CLEAR_MASK")) != 0) begin
        clear_cycle = int'(cycle);
      end
      waits = 0;
      do begin
        @(posedge clk);
        waits++;
        if (waits > 1000) begin
          fail($sformatf("no PREADY for address 0x%04h", request_addr));
          break;
        end
      end while (!pready);
      response_data  = prdata;
      response_error = pslverr;
      response_waits = waits;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      ->response_event;
    end
  end

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error);
    request_write = write;
    request_addr  = addr;
    request_wdata = wdata;
    ->request_event;
    @(response_event);
    rdata = response_data;
    error = response_error;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit          error;
    apb(1'b1, addr, data, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("write 0x%08h to 0x%04h: PSLVERR %0d, expected %0d", data, addr, error,
                     expect_error));
    end
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    apb(1'b0, addr, '0, data, error);
    if (error != expect_error) begin
      fail($sformatf("read of 0x%04h: PSLVERR %0d, expected %0d", addr, error, expect_error));
    end
  endtask

  task automatic check_reg(input string what, input logic [15:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = '1);
    logic [31:0] data;
    read_reg(addr, data);
    expect_eq($sformatf("%s (0x%04h)", what, addr), data & mask, expected & mask);
  endtask

  // EVENT SOURCES AND COUNTER MODEL
  bit          events_on = 1'b0;
  bit          hot_mode = 1'b0;  // events on two flows and two counters only
  int unsigned event_percent = 30;
  int unsigned late_percent = 50;  // packetizer SENT events that carry DEADLINE
  int unsigned flow_model [CNT_ENTRIES];
  int unsigned global_model [GLOBAL_IDS];
  int unsigned flow_history [HISTORY][CNT_ENTRIES];
  int unsigned global_history [HISTORY][GLOBAL_IDS];
  int          last_clear = -1000;
  bit          ul_flow_seen;
  bit          dl_flow_seen;
  bit [NUM_GLOBAL_CNT-1:0] global_seen_model;
  bit          cw_dl_seen;
  int unsigned known_ids [$];  // counter IDs of the tunnel build

  // Global counters 0 to 23 and the nine control-word counters of each port
  function automatic void build_known_ids();
    known_ids.delete();
    for (int id = 0; id < NUM_GLOBAL_CNT; id++) known_ids.push_back(id);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = 0; kind < NUM_CW_CNT; kind++) begin
        known_ids.push_back(int'(gcnt_cw(PORT_W'(port), hfh_cw_cnt_e'(kind))));
      end
    end
  endfunction

  function automatic int unsigned random_id();
    return known_ids[$urandom_range(known_ids.size() - 1)];
  endfunction

  function automatic bit is_cw_error(input int unsigned id);
    return id >= GCNT_CW_BASE && (id - GCNT_CW_BASE) % 16 >= CW_CNT_LATE
        && (id - GCNT_CW_BASE) % 16 <= CW_CNT_LOST;
  endfunction

  function automatic int cnt_index(input int flow, input int id);
    return flow * NUM_FLOW_CNT + id;
  endfunction

  bit events_driven = 1'b0;
  bit burst_mode = 1'b0;  // sources keep to their own rates and throttles

  // Ready flags of the last cycles, newest first
  localparam int unsigned READY_DELAY = 4;

  logic [READY_DELAY-1:0][NUM_FLOW_EVT-1:0] ready_history = '0;

  // The packetizer raises SENT in the cycle after its queue had room, and DEADLINE
  // only together with SENT for the same flow. Returns the pair {SENT, DEADLINE}.
  function automatic hfh_flow_evt_t [1:0] packetizer_events(input bit want,
                                                            input int unsigned late_percent,
                                                            input int unsigned flows);
    hfh_flow_evt_t [1:0] pair;
    pair = '0;
    if (want && ready_history[1][2]) begin
      pair[1].valid = 1'b1;
      pair[1].id    = CNT_UL_SENT;
      pair[1].flow  = FLOW_W'($urandom_range(flows - 1));
      if ($urandom_range(99) < late_percent) begin
        pair[0].valid = 1'b1;
        pair[0].id    = CNT_UL_DEADLINE;
        pair[0].flow  = pair[1].flow;
      end
    end
    return pair;
  endfunction

  // The playout sends bursts of 64 events in every 87 cycles, the others raise
  // events only while their queue has room.
  function automatic hfh_flow_evt_t burst_event(input int source);
    hfh_flow_evt_t event_out;
    int unsigned   phase;
    event_out      = '0;
    event_out.flow = FLOW_W'($urandom_range(NUM_FLOWS - 1));
    phase          = (cycle + ((source == 6) ? 40 : 0)) % 87;
    case (source)
      0: begin
        event_out.valid = flow_evt_ready[0] && ($urandom_range(99) < 90);
        event_out.id    = CNT_UL_DROPPED;
      end
      3, 4, 5: begin
        event_out.valid = flow_evt_ready[source] && ($urandom_range(99) < 90);
        event_out.id    = hfh_flow_cnt_e'($urandom_range(CNT_DL_FORMAT, CNT_DL_ACCEPTED));
      end
      6: begin
        event_out.valid = (phase < 64);
        event_out.id    = CNT_DL_LOST;
      end
      default: ;
    endcase
    return event_out;
  endfunction

  // Worst load of the sources in hfh_top: scheduler and parser raise an event in
  // every cycle their queue allows, seeing the ready flag four cycles late as a
  // registered source would, the page buffer raises a LOST event whenever its
  // ready flag is high, the playout sends 64 events in every 87 cycles, and the
  // packetizer raises an event in every cycle after its queue had room.
  bit worst_mode = 1'b0;

  function automatic hfh_flow_evt_t worst_event(input int source);
    hfh_flow_evt_t event_out;
    int unsigned   phase;
    bit            late_ready;
    event_out      = '0;
    event_out.flow = FLOW_W'($urandom_range(NUM_FLOWS - 1));
    phase          = (cycle + ((source == 6) ? 23 : 0)) % 87;
    late_ready     = ready_history[READY_DELAY-1][source];
    case (source)
      0: begin
        event_out.valid = late_ready;
        event_out.id    = CNT_UL_DROPPED;
      end
      3: begin
        event_out.valid = flow_evt_ready[3];
        event_out.id    = CNT_DL_LOST;
      end
      4, 5: begin
        event_out.valid = late_ready;
        event_out.id    = hfh_flow_cnt_e'($urandom_range(CNT_DL_FORMAT, CNT_DL_ACCEPTED));
      end
      6: begin
        event_out.valid = (phase < 64);
        event_out.id    = CNT_DL_LOST;
      end
      default: ;
    endcase
    return event_out;
  endfunction

  always @(negedge clk) begin
    ready_history = {ready_history[READY_DELAY-2:0], flow_evt_ready};
    if (events_on && worst_mode) begin
      events_driven = 1'b1;
      for (int source = 0; source < NUM_FLOW_EVT; source++) begin
        flow_evt[source] = worst_event(source);
      end
      flow_evt[2:1] = packetizer_events(1'b1, late_percent, NUM_FLOWS);
      // every global source in every cycle, mostly on one counter
      for (int source = 0; source < NUM_GLOBAL_EVT; source++) begin
        global_evt[source].valid = 1'b1;
        global_evt[source].id    = hfh_global_cnt_e'(($urandom_range(3) == 0)
                                                     ? random_id() : 0);
      end
    end else if (events_on && burst_mode) begin
      events_driven = 1'b1;
      for (int source = 0; source < NUM_FLOW_EVT; source++) begin
        flow_evt[source] = burst_event(source);
      end
      flow_evt[2:1] = packetizer_events(1'b1, late_percent, NUM_FLOWS);
    end else if (events_on) begin
      events_driven = 1'b1;
      // The page buffer, like its RTL source, raises an event only while its queue has room
      for (int source = 0; source < NUM_FLOW_EVT; source++) begin
        flow_evt[source].valid = ($urandom_range(99) < event_percent)
                                 && ((source != 3) || flow_evt_ready[3]);
        flow_evt[source].id    = hfh_flow_cnt_e'($urandom_range(hot_mode ? 1 : NUM_FLOW_CNT - 1));
        flow_evt[source].flow  = FLOW_W'($urandom_range(hot_mode ? 1 : NUM_FLOWS - 1));
        flow_evt[source].extra = MSG_SLOT_W'($urandom_range(255));
      end
      flow_evt[2:1] = packetizer_events($urandom_range(99) < event_percent, 50,
                                        hot_mode ? 2 : NUM_FLOWS);
      for (int source = 0; source < NUM_GLOBAL_EVT; source++) begin
        global_evt[source].valid = ($urandom_range(99) < event_percent / 3);
        global_evt[source].id    = hfh_global_cnt_e'(random_id());
      end
    end else if (events_driven) begin
      events_driven = 1'b0;
      flow_evt      = '0;
      global_evt    = '0;
    end
  end

  // The model is written with blocking assignments only. Mixing them with nonblocking
  // clears of the same array let a Verilator build with coverage drop the increments.
  always @(posedge clk) begin
    flow_history[cycle % HISTORY] = flow_model;
    global_history[cycle % HISTORY] = global_model;
    if (!rst_n) begin
      flow_model   = '{default: 0};
      global_model = '{default: 0};
    end else if (int'(cycle) == clear_cycle) begin
      flow_model   = '{default: 0};
      global_model = '{default: 0};
      last_clear   = int'(cycle);
    end else begin
      for (int source = 0; source < NUM_FLOW_EVT; source++) begin
        // Only the page buffer's events add their extra count
        if (flow_evt[source].valid) begin
          flow_model[cnt_index(flow_evt[source].flow, flow_evt[source].id)] +=
              (source == 3) ? int'(flow_evt[source].extra) + 1 : 1;
        end
      end
      for (int source = 0; source < NUM_GLOBAL_EVT; source++) begin
        if (global_evt[source].valid) global_model[global_evt[source].id]++;
      end
    end
    if (rst_n) begin
      for (int source = 0; source < NUM_FLOW_EVT; source++) begin
        if (flow_evt[source].valid) begin
          if (flow_evt[source].id inside {CNT_UL_DROPPED, CNT_UL_DEADLINE}) ul_flow_seen = 1'b1;
          if (flow_evt[source].id inside {[CNT_DL_LATE:CNT_DL_LOST]}) dl_flow_seen = 1'b1;
        end
      end
      for (int source = 0; source < NUM_GLOBAL_EVT; source++) begin
        if (global_evt[source].valid && global_evt[source].id < NUM_GLOBAL_CNT) begin
          global_seen_model[global_evt[source].id] = 1'b1;
        end
        if (global_evt[source].valid && is_cw_error(global_evt[source].id)) cw_dl_seen = 1'b1;
      end
    end
  end

  int unsigned max_lag = 0;  // cycles by which a read trailed its events
  int unsigned max_global_lag = 0;

  // Reads a flow counter and checks it against the model at the access cycle.
  task automatic check_flow_counter_live(input int flow, input int id);
    logic [31:0] data;
    bit          error;
    int unsigned access;
    int unsigned upper;
    int unsigned lower;
    apb(1'b0, flow_cnt_reg(flow, id), '0, data, error);
    access = last_access;
    upper = flow_history[access % HISTORY][cnt_index(flow, id)];
    lower = (int'(access) - int'(READ_LAG) <= last_clear) ? 0
          : flow_history[(access - READ_LAG) % HISTORY][cnt_index(flow, id)];
    if (error || data > upper || data < lower) begin
      fail($sformatf("flow %0d counter %0d read %0d, expected %0d to %0d (error %0d)", flow, id,
                     data, lower, upper, error));
    end

    // Age of the oldest event that the read missed
    for (int age = 0; age < HISTORY - 1 && int'(access) - age > last_clear; age++) begin
      if (flow_history[(access - age) % HISTORY][cnt_index(flow, id)] <= data) break;
      if (age + 1 > max_lag) max_lag = age + 1;
    end
  endtask

  // Reads a global counter and checks it against the model at the access cycle.
  task automatic check_global_counter_live(input int id);
    logic [31:0] data;
    bit          error;
    int unsigned access;
    int unsigned upper;
    int unsigned lower;
    apb(1'b0, global_cnt_reg(id), '0, data, error);
    access = last_access;
    upper = global_history[access % HISTORY][id];
    lower = (int'(access) - int'(READ_LAG) <= last_clear) ? 0
          : global_history[(access - READ_LAG) % HISTORY][id];
    if (error || data > upper || data < lower) begin
      fail($sformatf("global counter %0d read %0d, expected %0d to %0d (error %0d)", id, data,
                     lower, upper, error));
    end
    for (int age = 0; age < HISTORY - 1 && int'(access) - age > last_clear; age++) begin
      if (global_history[(access - age) % HISTORY][id] <= data) break;
      if (age + 1 > max_global_lag) max_global_lag = age + 1;
    end
  endtask

  task automatic check_all_counters();
    logic [31:0] data;
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      for (int id = 0; id < NUM_FLOW_CNT; id++) begin
        read_reg(flow_cnt_reg(flow, id), data);
        expect_eq($sformatf("flow %0d counter %0d", flow, id), data,
                  flow_model[cnt_index(flow, id)]);
      end
    end
    foreach (known_ids[i]) begin
      read_reg(global_cnt_reg(known_ids[i]), data);
      expect_eq($sformatf("global counter %0d", known_ids[i]), data, global_model[known_ids[i]]);
    end
  endtask

  // RESET
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    events_on = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    wait_cycles(4);
    if (pready !== 1'b0) fail("PREADY high during reset");
    rst_n = 1'b1;
    ul_flow_seen = 1'b0;
    dl_flow_seen = 1'b0;
    global_seen_model = '0;
    cw_dl_seen = 1'b0;
  endtask

  // REGISTER LIST
  typedef enum int {ACC_RO, ACC_RW, ACC_W1C} access_e;

  typedef struct {
    string       name;
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;        // bits that read back what was written
    logic [31:0] pattern;     // legal value with every writable bit set
    access_e     access;
  } reg_spec_t;

  reg_spec_t specs [$];

  function automatic void add_spec(input string name, input logic [15:0] addr,
                                   input logic [31:0] reset, input access_e access,
                                   input logic [31:0] mask = '0, input logic [31:0] pattern = '1);
    reg_spec_t spec;
    spec.name    = name;
    spec.addr    = addr;
    spec.reset   = reset;
    spec.access  = access;
    spec.mask    = mask;
    spec.pattern = pattern;
    specs.push_back(spec);
  endfunction

  function automatic logic [31:0] flow_format_mask();
    return h("HFH_FLOW_COMPRESSED_MASK") | h("HFH_FLOW_PORT_MASK") | h("HFH_FLOW_WIDTH_MASK")
         | h("HFH_FLOW_N_LOG2_MASK") | h("HFH_FLOW_SAMPLES_MASK") | h("HFH_FLOW_MANTISSA_MASK");
  endfunction

  // Every format bit but ENABLE set, with a legal mantissa width
  function automatic logic [31:0] flow_format_pattern(input int unsigned mantissa);
    return ~h("HFH_FLOW_ENABLE_MASK") & ~h("HFH_FLOW_MANTISSA_MASK")
         | place(mantissa, "HFH_FLOW_MANTISSA");
  endfunction

  function automatic void build_specs();
    logic [31:0] entry_mask;
    logic [31:0] range_mask;
    specs.delete();
    add_spec("ID", 16'(h("HFH_ID")), h("HFH_ID_VALUE"), ACC_RO);
    add_spec("CTRL", 16'(h("HFH_CTRL")), 0, ACC_RW,
             h("HFH_CTRL_UL_RESET_MASK") | h("HFH_CTRL_DL_RESET_MASK"),
             h("HFH_CTRL_UL_RESET_MASK") | h("HFH_CTRL_DL_RESET_MASK"));
    add_spec("STATUS", 16'(h("HFH_STATUS")), 0, ACC_RO);
    add_spec("FREE_PAGES", 16'(h("HFH_FREE_PAGES")), 32'(pb_free_pages), ACC_RO);
    add_spec("ERR_STATUS", 16'(h("HFH_ERR_STATUS")), 0, ACC_W1C);
    add_spec("IRQ_MASK", 16'(h("HFH_IRQ_MASK")), h("HFH_IRQ_MASK_RESET"), ACC_RW,
             h("HFH_ERR_ALL_MASK"));
    add_spec("TABLE_STATUS", 16'(h("HFH_TABLE_STATUS")), 0, ACC_RO);
    add_spec("UL_CHECK", 16'(h("HFH_UL_CHECK")), 0, ACC_RO);
    add_spec("DL_CHECK", 16'(h("HFH_DL_CHECK")), 0, ACC_RO);
    add_spec("DEST_MAC_LO", 16'(h("HFH_DEST_MAC_LO")), 0, ACC_RW, h("HFH_MAC_LO_MASK"));
    add_spec("DEST_MAC_HI", 16'(h("HFH_DEST_MAC_HI")), 0, ACC_RW, h("HFH_MAC_HI_MASK"));
    add_spec("SRC_MAC_LO", 16'(h("HFH_SRC_MAC_LO")), 0, ACC_RW, h("HFH_MAC_LO_MASK"));
    add_spec("SRC_MAC_HI", 16'(h("HFH_SRC_MAC_HI")), 0, ACC_RW, h("HFH_MAC_HI_MASK"));
    add_spec("LOCAL_MAC_LO", 16'(h("HFH_LOCAL_MAC_LO")), 0, ACC_RW, h("HFH_MAC_LO_MASK"));
    add_spec("LOCAL_MAC_HI", 16'(h("HFH_LOCAL_MAC_HI")), 0, ACC_RW, h("HFH_MAC_HI_MASK"));
    add_spec("VLAN", 16'(h("HFH_VLAN")), 0, ACC_RW,
             h("HFH_VLAN_TCI_MASK") | h("HFH_VLAN_ENABLE_MASK") | h("HFH_VLAN_RX_CHECK_MASK"));
    add_spec("ETHERTYPE", 16'(h("HFH_ETHERTYPE")), h("HFH_ETHERTYPE_RESET"), ACC_RW,
             h("HFH_ETHERTYPE_VALUE_MASK"));
    add_spec("ECPRI", 16'(h("HFH_ECPRI")), h("HFH_ECPRI_RESET"), ACC_RW,
             h("HFH_ECPRI_REVISION_MASK") | h("HFH_ECPRI_IQ_TYPE_MASK")
             | h("HFH_ECPRI_CW_TYPE_MASK"));
    add_spec("MAX_DATA_FIELD", 16'(h("HFH_MAX_DATA_FIELD")), h("HFH_MAX_DATA_FIELD_RESET"),
             ACC_RW, h("HFH_MAX_DATA_FIELD_VALUE_MASK"), h("HFH_MAX_DATA_FIELD_MAX"));
    for (int port = 0; port < NUM_PORTS; port++) begin
      add_spec($sformatf("PORT_CTRL[%0d]", port), port_reg(port, "HFH_PORT_CTRL_OFFSET"), 0,
               ACC_RW, h("HFH_PORT_CTRL_ENABLE_MASK") | h("HFH_PORT_CTRL_OPTION_MASK"),
               ~h("HFH_PORT_CTRL_ENABLE_MASK") & ~h("HFH_PORT_CTRL_OPTION_MASK")
               | place(h("HFH_PORT_CTRL_OPTION_MAX"), "HFH_PORT_CTRL_OPTION"));
      add_spec($sformatf("UL_RING[%0d]", port), port_reg(port, "HFH_UL_RING_OFFSET"), 0, ACC_RW,
               h("HFH_UL_RING_BASE_MASK") | h("HFH_UL_RING_BFS_MASK"));
      add_spec($sformatf("TX_OFFSET[%0d]", port), port_reg(port, "HFH_TX_OFFSET_OFFSET"), 0,
               ACC_RW, h("HFH_TX_OFFSET_VALUE_MASK"),
               ~h("HFH_TX_OFFSET_VALUE_MASK") | h("HFH_TX_OFFSET_MAX"));
      add_spec($sformatf("SUBCHANNEL2[%0d]", port), port_reg(port, "HFH_SUBCHANNEL2_OFFSET"), 0,
               ACC_RW, '1);
      add_spec($sformatf("CW_NS_LOW[%0d]", port), cw_reg(port, "HFH_CW_NS_LOW_OFFSET"), 0, ACC_RW,
               h("HFH_CW_NS_LOW_NS_MASK"));
      add_spec($sformatf("CW_NS_HIGH[%0d]", port), cw_reg(port, "HFH_CW_NS_HIGH_OFFSET"), 0,
               ACC_RW, h("HFH_CW_NS_HIGH_NS_MASK"));
      add_spec($sformatf("CW_CTRL[%0d]", port), cw_reg(port, "HFH_CW_CTRL_OFFSET"), 0, ACC_RW,
               h("HFH_CW_CTRL_XS_MASK") | h("HFH_CW_CTRL_SEQ_WINDOW_MASK"));
      for (int kind = 0; kind < h("HFH_NUM_CW_CNT"); kind++) begin
        add_spec($sformatf("CW_CNT[%0d][%0d]", port, kind), cw_cnt_reg(port, kind), 0, ACC_RO);
      end
    end
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      add_spec($sformatf("UL_FLOW[%0d]", flow), flow_reg(0, flow, "HFH_FLOW_FORMAT_OFFSET"), 0,
               ACC_RW, flow_format_mask(), flow_format_pattern(h("HFH_FLOW_MANTISSA_MAX")));
      add_spec($sformatf("UL_FLOW[%0d] M", flow), flow_reg(0, flow, "HFH_FLOW_FORMAT_OFFSET"), 0,
               ACC_RW, flow_format_mask(), flow_format_pattern(15));
      add_spec($sformatf("UL_BUDGET[%0d]", flow), flow_reg(0, flow, "HFH_UL_BUDGET_OFFSET"), 0,
               ACC_RW, h("HFH_UL_BUDGET_VALUE_MASK"));
      add_spec($sformatf("DL_FLOW[%0d]", flow), flow_reg(1, flow, "HFH_FLOW_FORMAT_OFFSET"), 0,
               ACC_RW, flow_format_mask(), flow_format_pattern(h("HFH_FLOW_MANTISSA_MAX")));
      add_spec($sformatf("DL_FLOW[%0d] M", flow), flow_reg(1, flow, "HFH_FLOW_FORMAT_OFFSET"), 0,
               ACC_RW, flow_format_mask(), flow_format_pattern(15));
      add_spec($sformatf("DL_SLOT[%0d]", flow), flow_reg(1, flow, "HFH_DL_SLOT_OFFSET"), 0,
               ACC_RW, h("HFH_DL_SLOT_BYTES_MASK"));
      add_spec($sformatf("DL_MAP[%0d]", flow), flow_reg(1, flow, "HFH_DL_MAP_OFFSET"), 0,
               ACC_RW, h("HFH_DL_MAP_BASE_MASK") | h("HFH_DL_MAP_SIZE_MASK"));
      add_spec($sformatf("DL_SEQ[%0d]", flow), flow_reg(1, flow, "HFH_DL_SEQ_OFFSET"), 0,
               ACC_RW, h("HFH_DL_SEQ_WINDOW_MASK"));
    end
    entry_mask = h("HFH_ENTRY_FLOW_MASK") | h("HFH_ENTRY_OFFSET_MASK");
    range_mask = h("HFH_RANGE_FIRST_MASK") | h("HFH_RANGE_COUNT_MASK") | h("HFH_RANGE_FLEXIBLE_MASK");
    for (int downlink = 0; downlink < 2; downlink++) begin
      // Copy A is in use after reset, so only copy B takes writes.
      for (int index = 0; index < TABLE_ENTRIES; index++) begin
        add_spec($sformatf("%s_ENTRY[B][%0d]", downlink ? "DL" : "UL", index),
                 entry_reg(downlink, 1, index), 0, ACC_RW, entry_mask);
        add_spec($sformatf("%s_ENTRY[A][%0d]", downlink ? "DL" : "UL", index),
                 entry_reg(downlink, 0, index), 0, ACC_RO);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        add_spec($sformatf("%s_RANGE[B][%0d]", downlink ? "DL" : "UL", port),
                 range_reg(downlink, 1, port), 0, ACC_RW, range_mask);
        add_spec($sformatf("%s_RANGE[A][%0d]", downlink ? "DL" : "UL", port),
                 range_reg(downlink, 0, port), 0, ACC_RO);
      end
    end
    for (int flow = 0; flow < NUM_FLOWS; flow += 9) begin
      for (int id = 0; id < NUM_FLOW_CNT; id++) begin
        add_spec($sformatf("FLOW_CNT[%0d][%0d]", flow, id), flow_cnt_reg(flow, id), 0, ACC_RO);
      end
    end
    for (int id = 0; id < NUM_GLOBAL_CNT; id++) begin
      add_spec($sformatf("GLOBAL_CNT[%0d]", id), global_cnt_reg(id), 0, ACC_RO);
    end
  endfunction

  // TESTS
  task automatic test_reset_values();
    foreach (specs[i]) check_reg(specs[i].name, specs[i].addr, specs[i].reset);
    expect_eq("ethertype port", eth_cfg.ethertype, 16'hAEFE);
    expect_eq("revision port", eth_cfg.revision, 1);
    expect_eq("IQ type port", eth_cfg.type_iq, 8'h80);
    expect_eq("CW type port", eth_cfg.type_cw, 8'h81);
    expect_eq("max data field port", eth_cfg.max_data_field, 1500);
    expect_eq("irq", irq, 0);
    expect_eq("ul stop", ul_stop, 0);
    expect_eq("dl clear", dl_clear, 0);
    expect_eq("tunnel selection out", cw_cfg, 0);
    expect_eq("minimal build selection out", minimal_cw_cfg, 0);
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    foreach (specs[i]) begin
      unique case (specs[i].access)
        ACC_RO: begin
          write_reg(specs[i].addr, 32'hFFFF_FFFF, 1'b1);
          check_reg({specs[i].name, " after refused write"}, specs[i].addr, specs[i].reset);
        end
        ACC_W1C: begin
          write_reg(specs[i].addr, 32'hFFFF_FFFF);
          check_reg({specs[i].name, " after W1C"}, specs[i].addr, specs[i].reset);
        end
        ACC_RW: begin
          write_reg(specs[i].addr, specs[i].pattern);
          check_reg({specs[i].name, " pattern"}, specs[i].addr, specs[i].pattern & specs[i].mask);
          write_reg(specs[i].addr, specs[i].reset);
          check_reg({specs[i].name, " restored"}, specs[i].addr, specs[i].reset);
        end
      endcase
    end

    // PREADY in the second access cycle, or the fourth for a flow counter
    read_reg(16'(h("HFH_ID")), data);
    expect_eq("access cycles of a register", response_waits, 2);
    read_reg(flow_cnt_reg(7, 3), data);
    expect_eq("access cycles of a flow counter", response_waits, 4);
    read_reg(global_cnt_reg(7), data);
    expect_eq("access cycles of a global counter", response_waits, 3);
    read_reg(entry_reg(1'b0, 1, 9), data);
    expect_eq("access cycles of a table entry", response_waits, 3);
    read_reg(range_reg(1'b1, 0, 2), data);
    expect_eq("access cycles of a table range", response_waits, 2);
    read_reg(flow_reg(1'b0, 4, "HFH_FLOW_FORMAT_OFFSET"), data);
    expect_eq("access cycles of a flow read", response_waits, 3);
    write_reg(flow_reg(1'b1, 4, "HFH_DL_SEQ_OFFSET"), 0);
    expect_eq("access cycles of a flow write", response_waits, 4);

    // WO bits read as zero
    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_CNT_CLEAR_MASK"));
    check_reg("CTRL after CNT_CLEAR", 16'(h("HFH_CTRL")), 0);
    read_reg(16'(h("HFH_ID")), data);
    expect_eq("ID code", field(data, "HFH_ID_CODE"), 16'h4846);
  endtask

  task automatic test_unmapped();
    logic [15:0] addresses [$];
    logic [31:0] data;
    addresses = '{16'h0024, 16'h0040, 16'h00FC, 16'h0128, 16'h01FC, 16'h0240, 16'h0FFC,
                  16'h1008, 16'h100C, 16'h13F8, 16'h1400, 16'h2400, 16'h3000, 16'h4104,
                  16'h4110, 16'h4200, 16'h4300, 16'h4514, 16'h4F00, 16'h5000, 16'h7FFC,
                  16'h8028, 16'h803C, 16'h8FE8, 16'h9060, 16'h907C, 16'hA000,
                  16'hFFFC, 16'h0001, 16'h0102, 16'h4003, 16'h8002,
                  // holes around the control-word registers and counters
                  16'h02FC, 16'h030C, 16'h031C, 16'h033C, 16'h0340, 16'h03FC, 16'h0301,
                  16'h90A4, 16'h90BC, 16'h90E4, 16'h9164, 16'h917C, 16'h9180, 16'h91FC,
                  16'h9200, 16'h9082};
    foreach (addresses[i]) begin
      // 0x4104 is a range register, the others are holes
      if (addresses[i] == 16'h4104) continue;
      read_reg(addresses[i], data, 1'b1);
      expect_eq($sformatf("unmapped read 0x%04h", addresses[i]), data, 0);
      write_reg(addresses[i], 32'h1234_5678, 1'b1);
    end

    // The build without the tunnel maps neither its registers nor its counters.
    to_minimal = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      addresses = '{cw_reg(port, "HFH_CW_NS_LOW_OFFSET"), cw_reg(port, "HFH_CW_NS_HIGH_OFFSET"),
                    cw_reg(port, "HFH_CW_CTRL_OFFSET")};
      for (int kind = 0; kind < h("HFH_NUM_CW_CNT"); kind++) begin
        addresses.push_back(cw_cnt_reg(port, kind));
      end
      foreach (addresses[i]) begin
        write_reg(addresses[i], 32'hFFFF_FFFF, 1'b1);
        read_reg(addresses[i], data, 1'b1);
        expect_eq($sformatf("minimal build read 0x%04h", addresses[i]), data, 0);
      end
    end
    read_reg(16'(h("HFH_IRQ_MASK")), data);
    expect_eq("minimal build IRQ_MASK", data, h("HFH_IRQ_MASK_RESET"));
    to_minimal = 1'b0;
    expect_eq("minimal build selection out", minimal_cw_cfg, 0);
  endtask

  task automatic test_locks();
    logic [31:0] data;
    logic [15:0] ctrl;

    // Port option and ring
    ctrl = port_reg(1, "HFH_PORT_CTRL_OFFSET");
    write_reg(ctrl, place(3, "HFH_PORT_CTRL_OPTION") | 1);
    write_reg(ctrl, place(5, "HFH_PORT_CTRL_OPTION") | 1, 1'b1);
    check_reg("option kept while enabled", ctrl, place(3, "HFH_PORT_CTRL_OPTION") | 1);
    write_reg(port_reg(1, "HFH_UL_RING_OFFSET"), 32'h0018_0010, 1'b1);
    check_reg("ring kept while enabled", port_reg(1, "HFH_UL_RING_OFFSET"), 0);
    write_reg(ctrl, place(3, "HFH_PORT_CTRL_OPTION"));
    write_reg(port_reg(1, "HFH_UL_RING_OFFSET"), 32'h0018_0010);
    write_reg(ctrl, place(12, "HFH_PORT_CTRL_OPTION"), 1'b1);
    write_reg(ctrl, place(11, "HFH_PORT_CTRL_OPTION"));
    expect_eq("port option out", port_cfg[1].option, 11);
    expect_eq("port ring out", port_cfg[1].ul_ring_bfs, 24);

    // Value ranges
    write_reg(port_reg(2, "HFH_TX_OFFSET_OFFSET"), h("HFH_TX_OFFSET_MAX"));
    write_reg(port_reg(2, "HFH_TX_OFFSET_OFFSET"), h("HFH_TX_OFFSET_MAX") + 1, 1'b1);
    check_reg("tx offset kept", port_reg(2, "HFH_TX_OFFSET_OFFSET"), h("HFH_TX_OFFSET_MAX"));
    write_reg(16'(h("HFH_MAX_DATA_FIELD")), 45, 1'b1);
    write_reg(16'(h("HFH_MAX_DATA_FIELD")), 46);
    write_reg(16'(h("HFH_MAX_DATA_FIELD")), 9001, 1'b1);
    write_reg(16'(h("HFH_MAX_DATA_FIELD")), 9000);
    check_reg("max data field", 16'(h("HFH_MAX_DATA_FIELD")), 9000);

    // Flow formats
    for (int downlink = 0; downlink < 2; downlink++) begin
      logic [15:0] format;
      logic [31:0] value;
      format = flow_reg(downlink, 5, "HFH_FLOW_FORMAT_OFFSET");
      value = place(2, "HFH_FLOW_PORT") | place(12, "HFH_FLOW_WIDTH") | place(4, "HFH_FLOW_SAMPLES");
      write_reg(format, value | 1);
      write_reg(format, value | 1 | place(3, "HFH_FLOW_N_LOG2"), 1'b1);
      write_reg(format, (value | 1) ^ place(1, "HFH_FLOW_COMPRESSED"), 1'b1);
      write_reg(format, value | 1);
      write_reg(flow_reg(downlink, 5, downlink ? "HFH_DL_SEQ_OFFSET" : "HFH_UL_BUDGET_OFFSET"),
                7, 1'b1);
      write_reg(format, value);
      write_reg(flow_reg(downlink, 5, downlink ? "HFH_DL_SEQ_OFFSET" : "HFH_UL_BUDGET_OFFSET"), 7);
      check_reg("flow format after disable", format, value);
    end
    for (int reader = 0; reader < UL_FMT_READERS; reader++) begin
      hfh_ul_flow_fmt_t ul_format;
      read_ul_fmt(reader, 5, ul_format);
      expect_eq($sformatf("ul flow out, reader %0d", reader), ul_format.budget, 7);
    end
    for (int reader = 0; reader < DL_FMT_READERS; reader++) begin
      hfh_dl_flow_fmt_t dl_format;
      read_dl_fmt(reader, 5, dl_format);
      expect_eq($sformatf("dl flow out, reader %0d", reader), dl_format.seq_window, 7);
    end

    // Downlink flow still being released
    pb_flow_busy[9] = 1'b1;
    check_reg("flow busy bit", flow_reg(1, 9, "HFH_FLOW_FORMAT_OFFSET"), h("HFH_FLOW_BUSY_MASK"));
    write_reg(flow_reg(1, 9, "HFH_FLOW_FORMAT_OFFSET"), 1, 1'b1);
    write_reg(flow_reg(1, 9, "HFH_DL_MAP_OFFSET"), 3, 1'b1);
    write_reg(flow_reg(1, 9, "HFH_DL_SLOT_OFFSET"), 3, 1'b1);
    pb_flow_busy[9] = 1'b0;
    write_reg(flow_reg(1, 9, "HFH_DL_MAP_OFFSET"), 3);
    write_reg(flow_reg(0, 9, "HFH_FLOW_FORMAT_OFFSET"), 1);

    // Table copy in use
    write_reg(entry_reg(0, 0, 3), 1, 1'b1);
    write_reg(range_reg(1, 0, 3), 1, 1'b1);
    write_reg(entry_reg(0, 1, 3), 1);
    write_reg(range_reg(1, 1, 3), 1);
  endtask

  // COMPRESSION FIELDS
  task automatic test_compression();
    for (int downlink = 0; downlink < 2; downlink++) begin
      logic [15:0] format;
      logic [31:0] base;
      logic [31:0] value;
      int unsigned mantissa;
      format = flow_reg(downlink, 12, "HFH_FLOW_FORMAT_OFFSET");
      // w = 20 keeps every legal M from lengthening the message
      base = place(1, "HFH_FLOW_PORT") | place(20, "HFH_FLOW_WIDTH") | place(2, "HFH_FLOW_SAMPLES")
           | place(1, "HFH_FLOW_N_LOG2");

      // M from 0 to 31 with COMPRESSED set, 8 to 16 accepted
      for (mantissa = 0; mantissa < 32; mantissa++) begin
        value = base | place(1, "HFH_FLOW_COMPRESSED") | place(mantissa, "HFH_FLOW_MANTISSA");
        write_reg(format, value, !(mantissa inside {[h("HFH_FLOW_MANTISSA_MIN"):
                                                     h("HFH_FLOW_MANTISSA_MAX")]}));
      end
      check_reg("last legal mantissa kept", format, base | place(1, "HFH_FLOW_COMPRESSED")
                                                    | place(16, "HFH_FLOW_MANTISSA"));
      write_reg(format, base | 1 | place(1, "HFH_FLOW_COMPRESSED") | place(9, "HFH_FLOW_MANTISSA"));
      if (downlink) begin
        for (int reader = 0; reader < DL_FMT_READERS; reader++) begin
          hfh_dl_flow_fmt_t dl_format;
          read_dl_fmt(reader, 12, dl_format);
          expect_eq("DL compressed out", dl_format.compressed, 1);
          expect_eq("DL mantissa out", dl_format.mantissa, 9);
        end
      end else begin
        for (int reader = 0; reader < UL_FMT_READERS; reader++) begin
          hfh_ul_flow_fmt_t ul_format;
          read_ul_fmt(reader, 12, ul_format);
          expect_eq("UL compressed out", ul_format.compressed, 1);
          expect_eq("UL mantissa out", ul_format.mantissa, 9);
        end
      end

      // M is part of the format, so it is locked while the flow is enabled
      write_reg(format, base | 1 | place(1, "HFH_FLOW_COMPRESSED") | place(10, "HFH_FLOW_MANTISSA"),
                1'b1);
      write_reg(format, base | place(1, "HFH_FLOW_COMPRESSED") | place(9, "HFH_FLOW_MANTISSA"));

      // without COMPRESSED any M is stored
      write_reg(format, base | place(3, "HFH_FLOW_MANTISSA"));
      check_reg("mantissa of an uncompressed flow", format, base | place(3, "HFH_FLOW_MANTISSA"));
      write_reg(format, 0);

      // the build without compression refuses COMPRESSED at every M
      to_minimal = 1'b1;
      write_reg(format, base | place(1, "HFH_FLOW_COMPRESSED") | place(12, "HFH_FLOW_MANTISSA"),
                1'b1);
      write_reg(format, base | 1 | place(1, "HFH_FLOW_COMPRESSED")
                        | place(16, "HFH_FLOW_MANTISSA"), 1'b1);
      check_reg("minimal build format after refusal", format, 0);
      write_reg(format, base | place(12, "HFH_FLOW_MANTISSA"));
      check_reg("minimal build uncompressed format", format, base | place(12, "HFH_FLOW_MANTISSA"));
      write_reg(format, 0);
      to_minimal = 1'b0;
    end
  endtask

  // PORT ENABLE RULES
  typedef struct {
    bit          enable;
    int unsigned option;
    int unsigned ring_base;
    int unsigned ring_bfs;
  } port_t;

  port_t ports [NUM_PORTS];

  function automatic int unsigned port_units(input int unsigned option);
    int unsigned table_m [12] = '{0, 1, 2, 4, 5, 8, 10, 16, 20, 24, 48, 16};
    return option < 12 ? table_m[option] : 0;
  endfunction

  // Expected STATUS.PORT_RULE of a PORT_CTRL write, written from the register map.
  function automatic int unsigned port_ctrl_expect(input int port, input bit enable,
                                                   input int unsigned option);
    int unsigned pages;
    int unsigned units;
    if (option > h("HFH_PORT_CTRL_OPTION_MAX")
        || (ports[port].enable && option != ports[port].option)) begin
      return h("HFH_PORT_RULE_OPTION");
    end
    if (!enable) return h("HFH_PORT_RULE_NONE");
    pages = (15 * port_units(option) * ports[port].ring_bfs + 255) / 256;
    if (ports[port].ring_base + pages > h("HFH_UL_RING_PAGE_LIMIT")) return h("HFH_PORT_RULE_RING");
    units = port_units(option);
    for (int other = 0; other < NUM_PORTS; other++) begin
      if (other != port && ports[other].enable) units += port_units(ports[other].option);
    end
    if (units > h("HFH_MAX_UNITS")) return h("HFH_PORT_RULE_UNITS");
    return h("HFH_PORT_RULE_NONE");
  endfunction

  task automatic port_ctrl(input int port, input bit enable, input int unsigned option);
    int unsigned rule;
    logic [31:0] status;
    rule = port_ctrl_expect(port, enable, option);
    write_reg(port_reg(port, "HFH_PORT_CTRL_OFFSET"),
              place(option, "HFH_PORT_CTRL_OPTION") | place(enable, "HFH_PORT_CTRL_ENABLE"),
              rule != h("HFH_PORT_RULE_NONE"));
    read_reg(16'(h("HFH_STATUS")), status);
    expect_eq($sformatf("port %0d enable %0d option %0d rule", port, enable, option),
              field(status, "HFH_STATUS_PORT_RULE"), rule);
    expect_eq("rule port", field(status, "HFH_STATUS_PORT"), port);
    if (rule == h("HFH_PORT_RULE_NONE")) begin
      ports[port].enable = enable;
      ports[port].option = option;
    end
  endtask

  task automatic port_ring(input int port, input int unsigned base, input int unsigned bfs);
    write_reg(port_reg(port, "HFH_UL_RING_OFFSET"),
              place(base, "HFH_UL_RING_BASE") | place(bfs, "HFH_UL_RING_BFS"), ports[port].enable);
    if (!ports[port].enable) begin
      ports[port].ring_base = base;
      ports[port].ring_bfs = bfs;
    end
  endtask

  // The enabled ports seen by the datapath must always obey both rules.
  task automatic check_port_outputs();
    int unsigned units = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int unsigned pages;
      expect_eq($sformatf("port %0d enable out", port), port_cfg[port].enable, ports[port].enable);
      expect_eq($sformatf("port %0d option out", port), port_cfg[port].option, ports[port].option);
      if (!port_cfg[port].enable) continue;
      units += port_units(port_cfg[port].option);
      pages = (15 * port_units(port_cfg[port].option) * port_cfg[port].ul_ring_bfs + 255) / 256;
      if (port_cfg[port].ul_ring_base + pages > 136) begin
        fail($sformatf("port %0d enabled with its ring reaching page %0d", port,
                       port_cfg[port].ul_ring_base + pages - 1));
      end
    end
    if (units > 96) fail($sformatf("enabled ports carry %0d units", units));
  endtask

  task automatic test_port_rules();
    foreach (ports[port]) ports[port] = '{enable: 1'b0, option: 0, ring_base: 0, ring_bfs: 0};

    // ring limits: exact fit, one page over, a partial last page
    port_ring(0, 91, 32);
    port_ctrl(0, 1'b1, 9);  // 45 pages from 91
    port_ctrl(0, 1'b0, 9);
    port_ring(0, 92, 32);
    port_ctrl(0, 1'b1, 9);
    port_ring(0, 134, 32);
    port_ctrl(0, 1'b1, 1);  // 480 bytes, 2 pages from 134
    port_ctrl(0, 1'b0, 1);
    port_ring(0, 135, 32);
    port_ctrl(0, 1'b1, 1);
    port_ring(0, 137, 0);
    port_ctrl(0, 1'b1, 1);
    port_ring(0, 136, 0);
    port_ctrl(0, 1'b1, 1);
    port_ctrl(0, 1'b0, 1);

    // a ring written for a smaller option is checked with the option that enables it
    port_ring(1, 100, 24);
    port_ctrl(1, 1'b0, 10);
    port_ctrl(1, 1'b1, 10);
    port_ring(1, 68, 24);
    port_ctrl(1, 1'b1, 10);
    port_ring(1, 0, 20);
    check_port_outputs();

    // units over the enabled ports
    port_ring(0, 0, 20);
    port_ctrl(0, 1'b1, 10);
    port_ring(2, 120, 32);
    port_ctrl(2, 1'b1, 1);
    port_ctrl(1, 1'b0, 10);
    port_ctrl(2, 1'b1, 1);
    port_ctrl(1, 1'b1, 10);
    port_ctrl(0, 1'b1, 10);
    port_ctrl(3, 1'b0, 10);
    port_ctrl(2, 1'b0, 1);
    port_ctrl(1, 1'b1, 10);
    port_ctrl(3, 1'b1, 10);
    check_port_outputs();

    // option refusals report their own rule
    port_ctrl(0, 1'b1, 9);
    port_ctrl(3, 1'b0, 12);
    port_ctrl(2, 1'b0, 2);
    check_port_outputs();
  endtask

  // Random port writes in any order, the datapath never sees an illegal set.
  task automatic test_port_random();
    int unsigned option_choices [12] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11};
    foreach (ports[port]) ports[port] = '{enable: 1'b0, option: 0, ring_base: 0, ring_bfs: 0};
    for (int step = 0; step < 400; step++) begin
      int port = $urandom_range(NUM_PORTS - 1);
      if ($urandom_range(2) == 0) begin
        port_ring(port, ($urandom_range(3) == 0) ? $urandom_range(1023) : $urandom_range(140),
                  $urandom_range(63));
      end else begin
        int unsigned option;
        option = ($urandom_range(4) == 0) ? ports[port].option
               : ($urandom_range(19) == 0) ? $urandom_range(15) : option_choices[$urandom_range(11)];
        port_ctrl(port, $urandom_range(99) < 70, option);
      end
      check_port_outputs();
    end
  endtask

  // TABLE MODEL
  typedef struct {
    int unsigned flow;
    int unsigned offset;
  } entry_t;

  typedef struct {
    int unsigned first;
    int unsigned count;
    bit          flexible;
  } range_t;

  typedef struct {
    bit          enable;
    int unsigned port;
    int unsigned width;
    int unsigned samples;
    int unsigned n_log2;
  } flow_t;

  entry_t      table_entries [TABLE_ENTRIES];
  range_t      table_ranges [NUM_PORTS];
  flow_t       flows [2][NUM_FLOWS];
  int unsigned options [NUM_PORTS];
  int unsigned resolved [TABLE_ENTRIES];
  int unsigned copy_in_use [2];

  function automatic int unsigned option_m(input int unsigned option);
    int unsigned table_m [12] = '{0, 1, 2, 4, 5, 8, 10, 16, 20, 24, 48, 16};
    return option < 12 ? table_m[option] : 0;
  endfunction

  // Expected rule and index, written from the register map.
  function automatic void table_expect(input bit downlink, output int unsigned rule,
                                       output int unsigned index);
    bit seen [NUM_FLOWS];
    rule = 0;
    index = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (table_ranges[port].first + table_ranges[port].count > 64) begin
        rule = 1;
        index = port;
        return;
      end
    end
    for (int high = 1; high < NUM_PORTS; high++) begin
      for (int low = 0; low < high; low++) begin
        if (table_ranges[high].count > 0 && table_ranges[low].count > 0
            && table_ranges[high].first < table_ranges[low].first + table_ranges[low].count
            && table_ranges[low].first < table_ranges[high].first + table_ranges[high].count) begin
          rule = 2;
          index = high;
          return;
        end
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      int unsigned packed_at = 0;
      int unsigned previous_offset = 0;
      int unsigned previous_end = 0;
      for (int step = 0; step < table_ranges[port].count; step++) begin
        int unsigned i = table_ranges[port].first + step;
        flow_t       f = flows[downlink][table_entries[i].flow];
        int unsigned start;
        int unsigned stop;
        bit          flexible = table_ranges[port].flexible;
        index = i;
        start = flexible ? table_entries[i].offset : packed_at;
        stop = start + 2 * f.width * f.samples;
        if (!f.enable || f.port != port || f.width < 8 || f.width > 20 || f.n_log2 > 4
            || f.samples == 0) begin
          rule = 3;
        end else if (seen[table_entries[i].flow]) begin
          rule = 4;
        end else if (flexible && start[0]) begin
          rule = 5;
        end else if (flexible && step > 0 && start < previous_offset) begin
          rule = 6;
        end else if (flexible && step > 0 && start < previous_end) begin
          rule = 7;
        end else if (stop > 120 * option_m(options[port])) begin
          rule = 8;
        end
        if (rule != 0) return;
        seen[table_entries[i].flow] = 1'b1;
        resolved[i] = start;
        previous_offset = start;
        previous_end = stop;
        packed_at = stop;
      end
    end
    index = 0;
  endfunction

  task automatic write_flow(input bit downlink, input int flow, input flow_t f);
    logic [15:0] format;
    format = flow_reg(downlink, flow, "HFH_FLOW_FORMAT_OFFSET");
    // Disable first so that any format may follow.
    write_reg(format, place(flows[downlink][flow].port, "HFH_FLOW_PORT")
                      | place(flows[downlink][flow].width, "HFH_FLOW_WIDTH")
                      | place(flows[downlink][flow].samples, "HFH_FLOW_SAMPLES")
                      | place(flows[downlink][flow].n_log2, "HFH_FLOW_N_LOG2"));
    write_reg(format, place(f.enable, "HFH_FLOW_ENABLE") | place(f.port, "HFH_FLOW_PORT")
                      | place(f.width, "HFH_FLOW_WIDTH") | place(f.samples, "HFH_FLOW_SAMPLES")
                      | place(f.n_log2, "HFH_FLOW_N_LOG2"));
    flows[downlink][flow] = f;
  endtask

  task automatic write_options(input int unsigned new_options [NUM_PORTS]);
    for (int port = 0; port < NUM_PORTS; port++) begin
      write_reg(port_reg(port, "HFH_PORT_CTRL_OFFSET"), place(new_options[port],
                                                             "HFH_PORT_CTRL_OPTION"));
      options[port] = new_options[port];
    end
  endtask

  task automatic write_table(input bit downlink, input int copy);
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      write_reg(entry_reg(downlink, copy, i), place(table_entries[i].flow, "HFH_ENTRY_FLOW")
                                              | place(table_entries[i].offset, "HFH_ENTRY_OFFSET"));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      write_reg(range_reg(downlink, copy, port),
                place(table_ranges[port].first, "HFH_RANGE_FIRST")
                | place(table_ranges[port].count, "HFH_RANGE_COUNT")
                | place(table_ranges[port].flexible, "HFH_RANGE_FLEXIBLE"));
    end
  endtask

  function automatic string prefix(input bit downlink);
    return downlink ? "HFH_TABLE_STATUS_DL" : "HFH_TABLE_STATUS_UL";
  endfunction

  task automatic wait_switch_idle(input bit downlink, output logic [31:0] status);
    int unsigned polls = 0;
    do begin
      read_reg(16'(h("HFH_TABLE_STATUS")), status);
      polls++;
    end while (field(status, {prefix(downlink), "_BUSY"}) != 0 && polls < 200);
    if (polls >= 200) fail("table switch never finished");
  endtask

  // Writes the model table into the inactive copy, switches and checks the outcome.
  task automatic switch_and_check_body(input bit downlink);
    logic [31:0] status;
    logic [31:0] check;
    int unsigned rule;
    int unsigned index;
    int          target;
    string       name;
    name = downlink ? "DL" : "UL";
    target = 1 - copy_in_use[downlink];
    write_table(downlink, target);
    table_expect(downlink, rule, index);
    write_reg(16'(h("HFH_CTRL")), downlink ? h("HFH_CTRL_DL_SWITCH_MASK")
                                           : h("HFH_CTRL_UL_SWITCH_MASK"));
    wait_switch_idle(downlink, status);
    read_reg(16'(downlink ? h("HFH_DL_CHECK") : h("HFH_UL_CHECK")), check);
    expect_eq({name, " check rule"}, field(check, "HFH_CHECK_RULE"), rule);
    expect_eq({name, " check index"}, field(check, "HFH_CHECK_INDEX"), index);
    expect_eq({name, " refused"}, field(status, {prefix(downlink), "_REFUSED"}), rule != 0);
    if (rule != 0) begin
      expect_eq({name, " copy kept"}, field(status, {prefix(downlink), "_COPY"}),
                copy_in_use[downlink]);
      return;
    end
    copy_in_use[downlink] = target;
    expect_eq({name, " copy"}, field(status, {prefix(downlink), "_COPY"}), target);
    expect_eq({name, " done"}, field(status, {prefix(downlink), "_DONE"}), 1);
    expect_eq({name, " port copies"}, field(status, {prefix(downlink), "_PORT_COPY"}),
              target ? 4'hF : 4'h0);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int step = 0; step < table_ranges[port].count; step++) begin
        int unsigned         i = table_ranges[port].first + step;
        hfh_table_entry_t    entry;
        hfh_ul_flow_offset_t offset;
        if (downlink) begin
          read_table_entry(target, i, entry);
          expect_eq($sformatf("DL entry %0d flow", i), entry.flow, table_entries[i].flow);
          expect_eq($sformatf("DL entry %0d offset", i), entry.offset, resolved[i]);
        end else begin
          read_ul_offset(target, table_entries[i].flow, offset);
          expect_eq($sformatf("UL flow %0d offset", table_entries[i].flow), offset.offset,
                    resolved[i]);
        end
      end
      if (downlink) begin
        expect_eq($sformatf("DL range %0d first", port), dl_range[target][port].first,
                  table_ranges[port].first);
        expect_eq($sformatf("DL range %0d count", port), dl_range[target][port].count,
                  table_ranges[port].count);
      end
    end
    if (!downlink) begin
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        bit                  mapped = 1'b0;
        hfh_ul_flow_offset_t offset;
        for (int port = 0; port < NUM_PORTS; port++) begin
          for (int step = 0; step < table_ranges[port].count; step++) begin
            if (table_entries[table_ranges[port].first + step].flow == flow) mapped = 1'b1;
          end
        end
        read_ul_offset(target, flow, offset);
        expect_eq($sformatf("UL flow %0d mapped", flow), offset.mapped, mapped);
      end
    end
  endtask

  // Served by one process so that the long body is not copied into every caller.
  bit   switch_downlink;
  event switch_request_event;
  event switch_done_event;

  initial begin
    forever begin
      @(switch_request_event);
      switch_and_check_body(switch_downlink);
      ->switch_done_event;
    end
  end

  task automatic switch_and_check(input bit downlink);
    switch_downlink = downlink;
    ->switch_request_event;
    @(switch_done_event);
  endtask

  // A legal table over four ports, used as the start of every directed case.
  task automatic base_setup(input bit downlink);
    flow_t f;
    write_options('{1, 3, 7, 0});
    for (int flow = 0; flow < 8; flow++) begin
      f.enable  = 1'b1;
      f.port    = flow < 3 ? 0 : flow < 5 ? 1 : 2;
      f.width   = 8 + flow;
      f.samples = flow == 0 ? 2 : 1;
      f.n_log2  = flow % 5;
      write_flow(downlink, flow, f);
    end
  endtask

  task automatic base_table();
    foreach (table_entries[i]) table_entries[i] = '{flow: 63, offset: 0};
    // port 0 packed: 32 + 18 + 20 = 70 of 120 bits
    table_entries[0] = '{flow: 0, offset: 0};
    table_entries[1] = '{flow: 1, offset: 0};
    table_entries[2] = '{flow: 2, offset: 0};
    // port 1 flexible: 22 bits at 100, 24 bits at 130
    table_entries[10] = '{flow: 3, offset: 100};
    table_entries[11] = '{flow: 4, offset: 130};
    // port 2 packed
    table_entries[20] = '{flow: 5, offset: 0};
    table_entries[21] = '{flow: 6, offset: 0};
    table_entries[22] = '{flow: 7, offset: 0};
    table_ranges[0] = '{first: 0, count: 3, flexible: 1'b0};
    table_ranges[1] = '{first: 10, count: 2, flexible: 1'b1};
    table_ranges[2] = '{first: 20, count: 3, flexible: 1'b0};
    table_ranges[3] = '{first: 40, count: 0, flexible: 1'b0};
  endtask

  task automatic test_table_rules();
    for (int downlink = 0; downlink < 2; downlink++) begin
      flow_t f;
      base_setup(downlink);
      for (int rule = 0; rule <= 8; rule++) begin
        base_table();
        unique case (rule)
          1: table_ranges[2] = '{first: 62, count: 3, flexible: 1'b0};
          2: table_ranges[1] = '{first: 2, count: 3, flexible: 1'b1};
          3: table_entries[21].flow = 1;
          4: table_entries[22].flow = 5;
          5: table_entries[11].offset = 131;
          6: table_entries[11].offset = 98;
          7: table_entries[11].offset = 120;
          8: table_entries[11].offset = 460;
          default: ;
        endcase
        switch_and_check(downlink);
      end

      // flow disabled, then a flow with a width out of range
      base_table();
      f = flows[downlink][6];
      f.enable = 1'b0;
      write_flow(downlink, 6, f);
      switch_and_check(downlink);
      f.enable = 1'b1;
      f.width = 21;
      write_flow(downlink, 6, f);
      switch_and_check(downlink);
      f.width = 14;
      write_flow(downlink, 6, f);

      // packed capacity on port 0, a port with option 0, then the legal table again
      base_table();
      f = flows[downlink][2];
      f.samples = 4;
      write_flow(downlink, 2, f);
      switch_and_check(downlink);
      f.samples = 1;
      write_flow(downlink, 2, f);
      base_table();
      table_ranges[3] = '{first: 40, count: 1, flexible: 1'b0};
      table_entries[40] = '{flow: 8, offset: 0};
      f = '{enable: 1'b1, port: 3, width: 8, samples: 1, n_log2: 0};
      write_flow(downlink, 8, f);
      switch_and_check(downlink);
      base_table();
      switch_and_check(downlink);
    end
    test_table_full();
  endtask

  // A full table on one port is the longest check and must end within 270 cycles.
  task automatic test_table_full();
    logic [31:0] status;
    int unsigned start;
    int unsigned long_reads;
    flow_t       f;
    write_options('{0, 0, 10, 0});
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      f = '{enable: 1'b1, port: 2, width: 8 + flow % 13, samples: 1 + flow % 3, n_log2: 0};
      write_flow(1'b0, flow, f);
    end
    foreach (table_ranges[port]) table_ranges[port] = '{first: 0, count: 0, flexible: 1'b0};
    table_ranges[2] = '{first: 0, count: 64, flexible: 1'b0};
    foreach (table_entries[i]) table_entries[i] = '{flow: 63 - i, offset: 0};
    write_table(1'b0, 1 - copy_in_use[0]);
    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_UL_SWITCH_MASK"));
    start = last_access;

    // Entry reads of the copy under check meet the check's own reads, wait one
    // cycle at most and must not slow the check.
    long_reads = 0;
    do begin
      logic [31:0] data;
      int unsigned i;
      i = $urandom_range(TABLE_ENTRIES - 1);
      read_reg(entry_reg(1'b0, 1 - copy_in_use[0], i), data);
      expect_eq($sformatf("entry %0d read during the check", i), data,
                place(table_entries[i].flow, "HFH_ENTRY_FLOW"));
      if (response_waits == 4) long_reads++;
      else expect_eq("access cycles of an entry during the check", response_waits, 3);
      read_reg(16'(h("HFH_TABLE_STATUS")), status);
    end while (field(status, "HFH_TABLE_STATUS_UL_BUSY") != 0 && cycle < start + 1000);
    if (last_access - start > 270) fail($sformatf("full table check took %0d cycles",
                                                  last_access - start));
    if (long_reads == 0) fail("no entry read met a read of the check");
    expect_eq("full table accepted", field(status, "HFH_TABLE_STATUS_UL_REFUSED"), 0);
    copy_in_use[0] = 1 - copy_in_use[0];
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      int unsigned         expected = 0;
      hfh_ul_flow_offset_t offset;
      for (int prior = 0; prior < i; prior++) begin
        expected += 2 * flows[0][63 - prior].width * flows[0][63 - prior].samples;
      end
      read_ul_offset(copy_in_use[0], 63 - i, offset);
      expect_eq($sformatf("packed offset of entry %0d", i), offset.offset, expected);
    end
  endtask

  task automatic random_table(input bit downlink);
    int unsigned next;
    int unsigned opts [NUM_PORTS];
    int unsigned option_choices [8] = '{0, 1, 2, 3, 5, 7, 10, 11};
    flow_t f;
    foreach (opts[port]) opts[port] = option_choices[$urandom_range(7)];
    write_options(opts);
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      f.enable  = ($urandom_range(19) != 0);
      f.port    = $urandom_range(3);
      f.width   = ($urandom_range(29) == 0) ? $urandom_range(31) : $urandom_range(8, 20);
      f.samples = ($urandom_range(49) == 0) ? 0 : $urandom_range(1, 6);
      f.n_log2  = ($urandom_range(49) == 0) ? 5 : $urandom_range(4);
      if (f.enable != flows[downlink][flow].enable || f.port != flows[downlink][flow].port
          || f.width != flows[downlink][flow].width || f.samples != flows[downlink][flow].samples
          || f.n_log2 != flows[downlink][flow].n_log2) begin
        write_flow(downlink, flow, f);
      end
    end
    next = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      table_ranges[port].first = ($urandom_range(9) == 0) ? $urandom_range(63) : next % 64;
      table_ranges[port].count = $urandom_range(0, 16);
      if ($urandom_range(14) == 0) table_ranges[port].count = 64;
      table_ranges[port].flexible = $urandom_range(1);
      next = table_ranges[port].first + table_ranges[port].count;
    end
    foreach (table_entries[i]) begin
      table_entries[i].flow = $urandom_range(NUM_FLOWS - 1);
      table_entries[i].offset = $urandom_range(8191);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      int unsigned offset = 2 * $urandom_range(40);
      for (int step = 0; step < table_ranges[port].count && table_ranges[port].first + step < 64;
           step++) begin
        int unsigned i = table_ranges[port].first + step;
        int unsigned candidate;
        if ($urandom_range(3) != 0) begin
          // mostly pick an unused flow of this port
          for (int tries = 0; tries < 64; tries++) begin
            candidate = $urandom_range(NUM_FLOWS - 1);
            if (flows[downlink][candidate].port == port) break;
          end
          table_entries[i].flow = candidate;
        end
        f = flows[downlink][table_entries[i].flow];
        table_entries[i].offset = offset + (($urandom_range(29) == 0) ? 1 : 0);
        if ($urandom_range(29) == 0) table_entries[i].offset = offset > 20 ? offset - 20 : 0;
        table_entries[i].offset &= 8191;
        offset += 2 * f.width * f.samples + 2 * $urandom_range(3);
      end
    end
  endtask

  task automatic test_table_random();
    for (int round = 0; round < 30; round++) begin
      bit downlink = round % 2;
      random_table(downlink);
      switch_and_check(downlink);
    end
  endtask

  // SWITCH TIMING
  task automatic expect_sel(input string what, input hfh_table_sel_t seen, input bit active,
                            input bit pending, input int flip_rfn = -1);
    if (seen.active != active || seen.pending != pending
        || (flip_rfn >= 0 && seen.flip_rfn != 8'(flip_rfn))) begin
      fail($sformatf("%s: active %0d pending %0d flip %0d, expected %0d %0d %0d", what,
                     seen.active, seen.pending, seen.flip_rfn, active, pending, flip_rfn));
    end
  endtask

  task automatic pulse_rf_start(input int port, input int rfn);
    @(negedge clk);
    fr_rf_start[port] = 1'b1;
    fr_rfn[port] = 12'(rfn);
    @(negedge clk);
    fr_rf_start[port] = 1'b0;
  endtask

  task automatic request_good_switch(input bit downlink, output logic [31:0] status);
    base_table();
    write_table(downlink, 1 - copy_in_use[downlink]);
    write_reg(16'(h("HFH_CTRL")), downlink ? h("HFH_CTRL_DL_SWITCH_MASK")
                                           : h("HFH_CTRL_UL_SWITCH_MASK"));
    wait_cycles(300);
    read_reg(16'(h("HFH_TABLE_STATUS")), status);
  endtask

  task automatic test_switch_ul();
    logic [31:0] status;
    base_setup(1'b0);
    for (int port = 0; port < 3; port++) begin
      write_reg(port_reg(port, "HFH_PORT_CTRL_OFFSET"), place(options[port],
                                                             "HFH_PORT_CTRL_OPTION") | 1);
    end
    fr_in_sync = 4'b0111;
    request_good_switch(1'b0, status);
    expect_eq("UL busy while waiting", field(status, "HFH_TABLE_STATUS_UL_BUSY"), 1);
    expect_eq("UL copy chosen", field(status, "HFH_TABLE_STATUS_UL_COPY"), 1);
    expect_eq("disabled port 3 flipped at once", field(status, "HFH_TABLE_STATUS_UL_PORT_COPY"),
              4'b1000);
    expect_sel("port 3", ul_table_sel[3], 1, 0);
    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_UL_SWITCH_MASK"), 1'b1);
    write_reg(entry_reg(0, 0, 5), 1, 1'b1);
    write_reg(entry_reg(0, 1, 5), 1, 1'b1);

    // port 2 at its boundary, exactly one cycle after the pulse
    @(negedge clk);
    fr_rf_start[2] = 1'b1;
    fr_rfn[2] = 12'h123;
    expect_sel("port 2 before", ul_table_sel[2], 0, 0);
    @(negedge clk);
    fr_rf_start[2] = 1'b0;
    expect_sel("port 2 after", ul_table_sel[2], 1, 1, 8'h23);
    expect_sel("port 0 still old", ul_table_sel[0], 0, 0);
    expect_sel("port 1 still old", ul_table_sel[1], 0, 0);

    // port 0 loses sync while waiting
    wait_cycles(20);
    fr_in_sync[0] = 1'b0;
    wait_cycles(2);
    expect_sel("port 0 out of sync", ul_table_sel[0], 1, 0);
    check_reg("UL still busy", 16'(h("HFH_TABLE_STATUS")), h("HFH_TABLE_STATUS_UL_BUSY_MASK"),
              h("HFH_TABLE_STATUS_UL_BUSY_MASK") | h("HFH_TABLE_STATUS_UL_DONE_MASK"));

    pulse_rf_start(1, 7);
    expect_sel("port 1 after", ul_table_sel[1], 1, 1, 7);
    wait_cycles(3);
    read_reg(16'(h("HFH_TABLE_STATUS")), status);
    expect_eq("UL idle", field(status, "HFH_TABLE_STATUS_UL_BUSY"), 0);
    expect_eq("UL done", field(status, "HFH_TABLE_STATUS_UL_DONE"), 1);
    expect_eq("UL pending ports", field(status, "HFH_TABLE_STATUS_UL_PORT_PENDING"), 4'b0110);
    check_reg("switched flag", 16'(h("HFH_ERR_STATUS")), h("HFH_ERR_UL_SWITCHED_MASK"),
              h("HFH_ERR_UL_SWITCHED_MASK"));
    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_UL_SWITCH_MASK"), 1'b1);
    write_reg(entry_reg(0, 0, 5), 1, 1'b1);

    // pending copies end at the next boundary or when the port goes idle
    pulse_rf_start(2, 12'h124);
    expect_sel("port 2 pending over", ul_table_sel[2], 1, 0, 8'h23);
    write_reg(port_reg(1, "HFH_PORT_CTRL_OFFSET"), place(options[1], "HFH_PORT_CTRL_OPTION"));
    wait_cycles(1);
    expect_sel("port 1 disabled", ul_table_sel[1], 1, 0);
    write_reg(entry_reg(0, 0, 5), 1);
    copy_in_use[0] = 1;

    // back to copy A with every port in sync
    write_reg(port_reg(1, "HFH_PORT_CTRL_OFFSET"), place(options[1], "HFH_PORT_CTRL_OPTION") | 1);
    fr_in_sync = 4'b1111;
    request_good_switch(1'b0, status);
    expect_eq("UL port copies before", field(status, "HFH_TABLE_STATUS_UL_PORT_COPY"), 4'b0111);
    for (int port = 0; port < 3; port++) begin
      pulse_rf_start(port, 40 + port);
      expect_sel($sformatf("port %0d back", port), ul_table_sel[port], 0, 1, 40 + port);
    end
    wait_cycles(3);
    check_reg("UL done again", 16'(h("HFH_TABLE_STATUS")), h("HFH_TABLE_STATUS_UL_DONE_MASK"),
              h("HFH_TABLE_STATUS_UL_BUSY_MASK") | h("HFH_TABLE_STATUS_UL_DONE_MASK"));
  endtask

  // Transmit BF numbering stub, one BF every 87 cycles per running port
  bit [NUM_PORTS-1:0] tx_running = '0;
  int                 tx_phase [NUM_PORTS];
  int                 tx_bf [NUM_PORTS];   // BF index within the radio frame
  int                 tx_rfn [NUM_PORTS];

  always @(negedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      tx_time[port] = '0;
      if (tx_running[port]) begin
        tx_phase[port]++;
        if (tx_phase[port] == BF_CYCLES) begin
          tx_phase[port] = 0;
          tx_bf[port]++;
          if (tx_bf[port] == BF_PER_RF) begin
            tx_bf[port] = 0;
            tx_rfn[port]++;
          end
        end
        if (tx_phase[port] == 0) begin
          tx_time[port].bf_start = 1'b1;
          tx_time[port].rfn = 12'(tx_rfn[port]);
          tx_time[port].z = 8'(tx_bf[port] / 256);
          tx_time[port].x = 8'(tx_bf[port] % 256);
        end
      end
    end
  end

  task automatic test_switch_dl();
    logic [31:0] status;
    int          flip_cycle [NUM_PORTS];
    base_setup(1'b1);
    for (int port = 0; port < 3; port++) begin
      write_reg(port_reg(port, "HFH_PORT_CTRL_OFFSET"), place(options[port],
                                                             "HFH_PORT_CTRL_OPTION") | 1);
    end
    // ports 0 and 1 run and reach Z=0, X=0 at different times, port 2 has no transmit timing
    for (int port = 0; port < 2; port++) begin
      tx_phase[port] = 0;
      tx_bf[port] = BF_PER_RF - 20 - 3 * port;
      tx_rfn[port] = 100 * (port + 1) + 255;
    end
    tx_running = 4'b0011;
    request_good_switch(1'b1, status);
    expect_eq("DL busy", field(status, "HFH_TABLE_STATUS_DL_BUSY"), 1);
    expect_eq("idle ports flipped at once", field(status, "HFH_TABLE_STATUS_DL_PORT_COPY"),
              4'b1100);
    expect_sel("port 2 quiet", dl_table_sel[2], 1, 0);

    fork
      begin
        for (int port = 0; port < 2; port++) begin
          wait (tx_time[port].bf_start && tx_time[port].z == 0 && tx_time[port].x == 0);
          flip_cycle[port] = int'(cycle);
          expect_sel($sformatf("port %0d before", port), dl_table_sel[port], 0, 0);
          @(negedge clk);
          expect_sel($sformatf("port %0d flipped", port), dl_table_sel[port], 1, 1,
                     (tx_rfn[port] + 1) % 256);
        end
      end
      begin
        wait_cycles(4000);
      end
    join_any
    disable fork;
    if (flip_cycle[1] - flip_cycle[0] != 3 * BF_CYCLES) begin
      fail($sformatf("port flips %0d cycles apart", flip_cycle[1] - flip_cycle[0]));
    end
    wait_cycles(3);
    read_reg(16'(h("HFH_TABLE_STATUS")), status);
    expect_eq("DL done", field(status, "HFH_TABLE_STATUS_DL_DONE"), 1);
    expect_eq("DL pending", field(status, "HFH_TABLE_STATUS_DL_PORT_PENDING"), 4'b0011);

    // pending ends at the next radio frame on port 0 and when port 1 loses timing
    tx_bf[0] = BF_PER_RF - 2;
    tx_running[1] = 1'b0;
    wait_cycles(3 * BF_CYCLES);
    expect_sel("port 0 pending over", dl_table_sel[0], 1, 0);
    expect_sel("port 1 quiet", dl_table_sel[1], 1, 0);
    check_reg("DL no pending", 16'(h("HFH_TABLE_STATUS")), 0,
              h("HFH_TABLE_STATUS_DL_PORT_PENDING_MASK"));
    tx_running = '0;
  endtask

  // COUNTERS
  task automatic test_counters(input bit hot, input bit with_clear);
    int unsigned rounds;
    event_percent = 8;
    events_on = 1'b1;
    rounds = 400;
    // narrow addresses exercise the forwarding paths
    hot_mode = hot;
    for (int round = 0; round < rounds; round++) begin
      if (with_clear && $urandom_range(99) == 0) begin
        write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_CNT_CLEAR_MASK"));
      end else if ($urandom_range(3) == 0) begin
        check_global_counter_live(hot ? $urandom_range(1) : random_id());
      end else begin
        check_flow_counter_live(hot ? $urandom_range(1) : $urandom_range(NUM_FLOWS - 1),
                                hot ? $urandom_range(1) : $urandom_range(NUM_FLOW_CNT - 1));
      end
    end
    events_on = 1'b0;
    wait_cycles(200);
    check_all_counters();
  endtask

  // Full-rate bursts with APB reads back to back, checked once traffic stops
  task automatic test_counters_burst();
    logic [31:0] data;
    burst_mode = 1'b1;
    events_on  = 1'b1;
    for (int round = 0; round < 600; round++) begin
      read_reg(flow_cnt_reg($urandom_range(NUM_FLOWS - 1), $urandom_range(NUM_FLOW_CNT - 1)), data);
    end
    events_on  = 1'b0;
    burst_mode = 1'b0;
    wait_cycles(400);
    check_all_counters();
  endtask

  // Every source at its worst rate with back-to-back flow counter reads, each
  // read checked against the 100-cycle bound. Reads aim at the LOST counters,
  // where the playout and the page buffer meet, then at every counter.
  task automatic test_counters_worst();
    worst_mode = 1'b1;
    events_on  = 1'b1;
    for (int round = 0; round < 1500; round++) begin
      int id;
      id = (round < 750) ? int'(CNT_DL_LOST) : $urandom_range(NUM_FLOW_CNT - 1);
      check_flow_counter_live($urandom_range(NUM_FLOWS - 1), id);
    end
    $display("largest counter lag %0d cycles, bound %0d", max_lag, READ_LAG);
    for (int round = 0; round < 500; round++) begin
      check_global_counter_live(($urandom_range(1) == 0) ? 0 : random_id());
    end
    $display("largest global counter lag %0d cycles, bound %0d", max_global_lag, READ_LAG);
    events_on  = 1'b0;
    worst_mode = 1'b0;
    wait_cycles(400);
    check_all_counters();
  endtask

  // The uplink counters at their worst after a long MAC stall: every message the
  // packetizer judges is late, as fast as its queue allows, while the scheduler
  // drops as fast as its queue allows. Back-to-back reads, first of SENT and
  // DEADLINE only and then of DROPPED as well, take one cycle in five of the RAMs
  // those sources fill, and every read is checked against the 100-cycle bound.
  task automatic test_counters_ul_worst();
    worst_mode   = 1'b1;
    late_percent = 100;
    events_on    = 1'b1;
    for (int round = 0; round < 2000; round++) begin
      int id;
      case ((round < 700) ? $urandom_range(1) : $urandom_range(2))
        0: id = int'(CNT_UL_SENT);
        1: id = int'(CNT_UL_DEADLINE);
        default: id = int'(CNT_UL_DROPPED);
      endcase
      check_flow_counter_live($urandom_range(NUM_FLOWS - 1), id);
      if (round == 1000) late_percent = 70;
    end
    $display("largest counter lag %0d cycles, bound %0d", max_lag, READ_LAG);
    events_on    = 1'b0;
    worst_mode   = 1'b0;
    late_percent = 50;
    wait_cycles(400);
    check_all_counters();
  endtask

  task automatic test_counter_clear();
    // a clear in the middle of traffic, then a clear while the queues are full
    test_counters(1'b0, 1'b1);
    event_percent = 8;
    events_on = 1'b1;
    wait_cycles(50);
    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_CNT_CLEAR_MASK"));
    wait_cycles(50);
    events_on = 1'b0;
    wait_cycles(200);
    check_all_counters();
  endtask


  // CONTROL-WORD TUNNEL REGISTERS
  typedef struct {
    bit [63:0]   ns;
    bit [3:0]    xs;
    int unsigned window;
  } cw_port_t;

  cw_port_t cw_ports [NUM_PORTS];

  task automatic write_cw(input int port, input bit [63:0] ns, input bit [3:0] xs,
                          input int unsigned window, input bit refused);
    write_reg(cw_reg(port, "HFH_CW_NS_LOW_OFFSET"), ns[31:0], refused);
    write_reg(cw_reg(port, "HFH_CW_NS_HIGH_OFFSET"), ns[63:32], refused);
    write_reg(cw_reg(port, "HFH_CW_CTRL_OFFSET"),
              place(xs, "HFH_CW_CTRL_XS") | place(window, "HFH_CW_CTRL_SEQ_WINDOW"), refused);
    if (!refused) begin
      cw_ports[port].ns     = ns & ~64'd1;
      cw_ports[port].xs     = xs;
      cw_ports[port].window = window;
    end
  endtask

  // Registers read back and the selection seen by the datapath, from the register map.
  task automatic check_cw(input int port);
    bit active;
    check_reg($sformatf("CW_NS_LOW[%0d]", port), cw_reg(port, "HFH_CW_NS_LOW_OFFSET"),
              cw_ports[port].ns[31:0]);
    check_reg($sformatf("CW_NS_HIGH[%0d]", port), cw_reg(port, "HFH_CW_NS_HIGH_OFFSET"),
              cw_ports[port].ns[63:32]);
    check_reg($sformatf("CW_CTRL[%0d]", port), cw_reg(port, "HFH_CW_CTRL_OFFSET"),
              place(cw_ports[port].xs, "HFH_CW_CTRL_XS")
              | place(cw_ports[port].window, "HFH_CW_CTRL_SEQ_WINDOW"));
    active = ports[port].enable && ports[port].option >= 1 && ports[port].option <= 11
          && cw_ports[port].ns != 0 && cw_ports[port].xs != 0;
    expect_eq($sformatf("port %0d tunnel active", port), cw_cfg[port].active, active);
    expect_eq($sformatf("port %0d Ns out", port), cw_cfg[port].ns_select, cw_ports[port].ns);
    expect_eq($sformatf("port %0d Xs out", port), cw_cfg[port].xs_select, cw_ports[port].xs);
    expect_eq($sformatf("port %0d window out", port), cw_cfg[port].seq_window,
              cw_ports[port].window);
  endtask

  task automatic test_cw_registers();
    foreach (ports[port]) ports[port] = '{enable: 1'b0, option: 0, ring_base: 0, ring_bfs: 0};
    foreach (cw_ports[port]) cw_ports[port] = '{ns: 0, xs: 0, window: 0};

    // Ns 0 is never selected, whatever is written
    write_cw(0, 64'd1, 4'h1, 0, 1'b0);
    check_cw(0);
    expect_eq("Ns 0 alone selects nothing", cw_cfg[0].ns_select, 0);
    write_cw(0, '1, 4'hF, 16'hFFFF, 1'b0);
    check_cw(0);
    write_cw(0, 64'h8000_0000_0000_0001, 4'h8, 3, 1'b0);
    check_cw(0);

    // each port has its own registers
    for (int port = 0; port < NUM_PORTS; port++) begin
      write_cw(port, {32'h1357_9BDF ^ 32'(port), 32'h2468_ACE0 << port}, 4'(1 << port),
               100 + port, 1'b0);
    end
    for (int port = 0; port < NUM_PORTS; port++) check_cw(port);

    // locked while the port is enabled, including by a port of option 0
    port_ring(1, 0, 20);
    port_ctrl(1, 1'b1, 3);
    write_cw(1, 64'h0F0, 4'h3, 7, 1'b1);
    check_cw(1);
    check_cw(0);
    port_ctrl(1, 1'b0, 3);
    write_cw(1, 64'h0F0, 4'h3, 7, 1'b0);
    check_cw(1);
    port_ctrl(1, 1'b1, 0);
    write_cw(1, 64'h0F00, 4'h1, 8, 1'b1);
    check_cw(1);

    // active needs an enabled port with an option and some Ns and Xs
    port_ctrl(1, 1'b0, 0);
    for (int step = 0; step < 64; step++) begin
      int port;
      port = $urandom_range(NUM_PORTS - 1);
      if (ports[port].enable) begin
        if ($urandom_range(3) == 0) write_cw(port, 64'($urandom), 4'($urandom), $urandom, 1'b1);
        port_ctrl(port, 1'b0, ports[port].option);
      end else begin
        bit [63:0] ns;
        bit [3:0]  xs;
        ns = ($urandom_range(3) == 0) ? 64'($urandom_range(1)) : {$urandom, $urandom};
        xs = ($urandom_range(3) == 0) ? 4'd0 : 4'($urandom_range(15));
        write_cw(port, ns, xs, $urandom_range(65535), 1'b0);
        port_ring(port, 0, 20);
        port_ctrl(port, 1'b1, ($urandom_range(4) == 0) ? 0 : $urandom_range(1, 11));
      end
      for (int other = 0; other < NUM_PORTS; other++) check_cw(other);
    end
    for (int port = 0; port < NUM_PORTS; port++) port_ctrl(port, 1'b0, ports[port].option);
  endtask

  // CONTROL-WORD COUNTERS
  // Every counter ID of every port gets its own number of events, from several
  // sources at once, then one clear empties them all.
  task automatic test_cw_counters();
    logic [31:0] data;
    int unsigned expected [NUM_PORTS][NUM_CW_CNT];

    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = 0; kind < NUM_CW_CNT; kind++) begin
        expected[port][kind] = 1 + port * NUM_CW_CNT + kind;
      end
    end
    for (int round = 0; round < 60; round++) begin
      @(negedge clk);
      for (int source = 0; source < NUM_GLOBAL_EVT; source++) begin
        global_evt[source] = '0;
        if ($urandom_range(2) != 0) begin
          int port;
          int kind;
          port = $urandom_range(NUM_PORTS - 1);
          kind = $urandom_range(NUM_CW_CNT - 1);
          if (expected[port][kind] > 0) begin
            expected[port][kind]--;
            global_evt[source] = '{valid: 1'b1, id: gcnt_cw(PORT_W'(port), hfh_cw_cnt_e'(kind))};
          end
        end
      end
    end
    @(negedge clk);
    global_evt = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = 0; kind < NUM_CW_CNT; kind++) begin
        while (expected[port][kind] > 0) begin
          @(negedge clk);
          global_evt[$urandom_range(NUM_GLOBAL_EVT - 1)] =
              '{valid: 1'b1, id: gcnt_cw(PORT_W'(port), hfh_cw_cnt_e'(kind))};
          expected[port][kind]--;
          @(negedge clk);
          global_evt = '0;
        end
      end
    end
    wait_cycles(READ_LAG);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = 0; kind < NUM_CW_CNT; kind++) begin
        check_reg($sformatf("CW%0d counter %0d", port, kind), cw_cnt_reg(port, kind),
                  1 + port * NUM_CW_CNT + kind);
      end
    end
    for (int id = 0; id < NUM_GLOBAL_CNT; id++) begin
      check_reg($sformatf("global counter %0d untouched", id), global_cnt_reg(id), 0);
    end
    read_reg(cw_cnt_reg(2, 4), data);
    expect_eq("access cycles of a control-word counter", response_waits, 3);

    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_CNT_CLEAR_MASK"));
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = 0; kind < NUM_CW_CNT; kind++) begin
        check_reg($sformatf("CW%0d counter %0d cleared", port, kind), cw_cnt_reg(port, kind), 0);
      end
    end

    // counting goes on after the clear, and under random load from every source
    event_percent = 8;
    events_on = 1'b1;
    for (int round = 0; round < 300; round++) begin
      check_global_counter_live(random_id());
    end
    events_on = 1'b0;
    wait_cycles(200);
    check_all_counters();
  endtask

  // ERR_STATUS.CW_DL follows the downlink kinds of the control-word counters only.
  task automatic test_cw_error();
    write_reg(16'(h("HFH_IRQ_MASK")), ~h("HFH_ERR_CW_DL_MASK"));
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = 0; kind < NUM_CW_CNT; kind++) begin
        bit sets;
        sets = kind inside {CW_CNT_LATE, CW_CNT_EARLY, CW_CNT_DUPLICATE, CW_CNT_SEQUENCE,
                            CW_CNT_FORMAT, CW_CNT_LOST};
        write_reg(16'(h("HFH_ERR_STATUS")), '1);
        @(negedge clk);
        global_evt[8 + (port + kind) % 4] =
            '{valid: 1'b1, id: gcnt_cw(PORT_W'(port), hfh_cw_cnt_e'(kind))};
        @(negedge clk);
        global_evt = '0;
        wait_cycles(3);
        check_reg($sformatf("ERR_STATUS after CW%0d counter %0d", port, kind),
                  16'(h("HFH_ERR_STATUS")), sets ? h("HFH_ERR_CW_DL_MASK") : 0);
        expect_eq($sformatf("irq after CW%0d counter %0d", port, kind), irq, sets);
      end
    end

    // masked, and set again by an event in the cycle of the clearing write
    write_reg(16'(h("HFH_IRQ_MASK")), '1);
    wait_cycles(3);
    expect_eq("CW_DL masked", irq, 0);
    fork
      write_reg(16'(h("HFH_ERR_STATUS")), h("HFH_ERR_CW_DL_MASK"));
      begin
        wait (penable);
        global_evt[11] = '{valid: 1'b1, id: gcnt_cw(PORT_W'(3), CW_CNT_FORMAT)};
        @(negedge clk);
        global_evt[11] = '0;
      end
    join
    wait_cycles(3);
    check_reg("CW_DL set wins", 16'(h("HFH_ERR_STATUS")), h("HFH_ERR_CW_DL_MASK"));
    write_reg(16'(h("HFH_ERR_STATUS")), h("HFH_ERR_CW_DL_MASK"));
    check_reg("CW_DL cleared", 16'(h("HFH_ERR_STATUS")), 0);
  endtask

  // INTERRUPT
  task automatic test_irq();
    logic [31:0] expected;
    event_percent = 6;
    events_on = 1'b1;
    wait_cycles(500);
    events_on = 1'b0;
    wait_cycles(10);
    expect_eq("irq masked", irq, 0);
    expected = {1'b0, cw_dl_seen, 4'b0000, dl_flow_seen, ul_flow_seen, global_seen_model};
    check_reg("ERR_STATUS", 16'(h("HFH_ERR_STATUS")), expected);

    write_reg(16'(h("HFH_IRQ_MASK")), ~h("HFH_ERR_DL_FLOW_MASK"));
    wait_cycles(3);
    expect_eq("irq on DL flow error", irq, dl_flow_seen);
    write_reg(16'(h("HFH_ERR_STATUS")), h("HFH_ERR_DL_FLOW_MASK"));
    wait_cycles(3);
    expect_eq("irq after W1C", irq, 0);
    check_reg("ERR_STATUS after W1C", 16'(h("HFH_ERR_STATUS")),
              expected & ~h("HFH_ERR_DL_FLOW_MASK"));

    // an event in the cycle of the clearing write keeps the bit
    write_reg(16'(h("HFH_ERR_STATUS")), '1);
    write_reg(16'(h("HFH_IRQ_MASK")), ~(1 << GCNT_TIMING_RESYNC));
    @(negedge clk);
    global_evt[3] = '{valid: 1'b1, id: GCNT_TIMING_RESYNC};
    @(negedge clk);
    global_evt[3] = '0;
    wait_cycles(3);
    expect_eq("irq on resync", irq, 1);
    fork
      write_reg(16'(h("HFH_ERR_STATUS")), 1 << GCNT_TIMING_RESYNC);
      begin
        wait (penable);
        global_evt[4] = '{valid: 1'b1, id: GCNT_TIMING_RESYNC};
        @(negedge clk);
        global_evt[4] = '0;
      end
    join
    wait_cycles(3);
    check_reg("ERR_STATUS set wins", 16'(h("HFH_ERR_STATUS")), 1 << GCNT_TIMING_RESYNC);
    expect_eq("irq held", irq, 1);
  endtask

  // DATAPATH RESETS
  task automatic test_datapath_resets();
    write_reg(16'(h("HFH_DEST_MAC_LO")), 32'h0102_0304);
    pk_idle = 1'b0;
    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_UL_RESET_MASK"));
    expect_eq("ul stop", ul_stop, 1);
    wait_cycles(10);
    expect_eq("ul clear waits for the packetizer", ul_clear, 0);
    check_reg("not cleared yet", 16'(h("HFH_STATUS")), 0, h("HFH_STATUS_UL_CLEARED_MASK"));
    pk_idle = 1'b1;
    wait_cycles(2);
    expect_eq("ul clear", ul_clear, 1);
    check_reg("cleared", 16'(h("HFH_STATUS")), h("HFH_STATUS_UL_CLEARED_MASK"),
              h("HFH_STATUS_UL_CLEARED_MASK"));
    pk_idle = 1'b0;
    wait_cycles(5);
    expect_eq("ul clear held", ul_clear, 1);
    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_DL_RESET_MASK"));
    expect_eq("ul stop released", ul_stop, 0);
    expect_eq("ul clear released", ul_clear, 0);
    expect_eq("dl clear", dl_clear, 1);
    expect_eq("configuration kept", eth_cfg.dest_mac[31:0], 32'h0102_0304);

    // the packetizer was already idle
    pk_idle = 1'b1;
    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_UL_RESET_MASK"));
    expect_eq("dl clear released", dl_clear, 0);
    wait_cycles(6);
    expect_eq("ul clear from idle", ul_clear, 1);
    write_reg(16'(h("HFH_CTRL")), 0);
    expect_eq("all released", {ul_stop, ul_clear, dl_clear}, 0);
    pb_busy = 1'b1;
    check_reg("pool busy", 16'(h("HFH_STATUS")), h("HFH_STATUS_POOL_BUSY_MASK"));
    pb_busy = 1'b0;
  endtask

  // UPLINK CLEAR AFTER LATE PICKS
  // With every unit idle the clear still waits for a pick made in the third cycle after
  // the write to reach the pick queue, so it comes five cycles after the stop.
  task automatic hold_clear(input int unsigned count);
    repeat (count) begin
      @(negedge clk);
      if (ul_clear) fail("uplink clear while a message is on its way");
    end
  endtask

  task automatic test_ul_clear_in_flight();
    int unsigned stop_seen;
    pk_idle = 1'b1;
    fork
      write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_UL_RESET_MASK"));
    join_none
    do @(negedge clk); while (!ul_stop);
    stop_seen = cycle;
    while (!ul_clear && (cycle < stop_seen + 50)) @(negedge clk);
    expect_eq("cycles from the stop to the clear", cycle - stop_seen, 5);
    wait fork;
    check_reg("cleared", 16'(h("HFH_STATUS")), h("HFH_STATUS_UL_CLEARED_MASK"),
              h("HFH_STATUS_UL_CLEARED_MASK"));
    write_reg(16'(h("HFH_CTRL")), 0);
    expect_eq("released", {ul_stop, ul_clear}, 0);

    // each unit between the pick and the line holds the clear back on its own
    for (int unsigned unit = 0; unit < 4; unit++) begin
      {pick_queued, dm_idle, desc_valid, pk_idle} = 4'b0101 ^ (4'b1000 >> unit);
      write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_UL_RESET_MASK"));
      wait_cycles(20);
      expect_eq($sformatf("clear held by unit %0d", unit), ul_clear, 0);
      {pick_queued, dm_idle, desc_valid, pk_idle} = 4'b0101;
      wait_cycles(1);
      expect_eq($sformatf("clear one cycle after unit %0d", unit), ul_clear, 0);
      wait_cycles(1);
      expect_eq($sformatf("clear two cycles after unit %0d", unit), ul_clear, 1);
      write_reg(16'(h("HFH_CTRL")), 0);
    end

    // the last possible pick shows in the queue in the fourth cycle of the stop, then
    // passes through the demapper and the descriptor stage into the packetizer
    fork
      write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_UL_RESET_MASK"));
    join_none
    do @(negedge clk); while (!ul_stop);
    wait_cycles(3);
    pick_queued = 1'b1;
    hold_clear(1);
    {pick_queued, dm_idle} = 2'b00;
    hold_clear(3);
    {dm_idle, desc_valid} = 2'b11;
    hold_clear(1);
    {desc_valid, pk_idle} = 2'b00;
    hold_clear(5);
    pk_idle = 1'b1;
    wait_cycles(1);
    expect_eq("clear one cycle after the path", ul_clear, 0);
    wait_cycles(1);
    expect_eq("clear two cycles after the path", ul_clear, 1);
    wait fork;
    write_reg(16'(h("HFH_CTRL")), 0);
  endtask

  // RESET IN MID-OPERATION
  task automatic test_reset_mid_operation();
    logic [31:0] status;
    base_setup(1'b0);
    base_table();
    write_table(1'b0, 1);
    write_reg(16'(h("HFH_ETHERTYPE")), 16'h1234);
    write_reg(16'(h("HFH_IRQ_MASK")), 0);
    event_percent = 8;
    events_on = 1'b1;
    write_reg(16'(h("HFH_CTRL")), h("HFH_CTRL_UL_SWITCH_MASK") | h("HFH_CTRL_UL_RESET_MASK"));
    wait_cycles($urandom_range(5, 60));

    // reset lands during the check, with events queued and a transfer in flight
    fork
      begin
        logic [31:0] data;
        bit error;
        apb(1'b0, flow_cnt_reg(3, 3), '0, data, error);
      end
      begin
        @(negedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    psel = 1'b0;
    penable = 1'b0;
    events_on = 1'b0;
    wait_cycles(1);
    if (pready !== 1'b0) fail("PREADY high in reset");
    wait_cycles(3);
    if (pready !== 1'b0 || irq !== 1'b0) fail("PREADY or irq high in reset");

    // setup phase in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = 16'(h("HFH_ID"));
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    expect_eq("ID right after reset", prdata, h("HFH_ID_VALUE"));
    expect_eq("no error right after reset", pslverr, 0);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    ul_flow_seen = 1'b0;
    dl_flow_seen = 1'b0;
    global_seen_model = '0;
    cw_dl_seen = 1'b0;
    foreach (flows[d, f]) flows[d][f] = '{default: 0};
    copy_in_use = '{0, 0};

    test_reset_values();
    check_all_counters();

    // a PORT_CTRL write held through a reset is checked on its own port and option
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = port_reg(2, "HFH_PORT_CTRL_OFFSET");
    pwdata = place(12, "HFH_PORT_CTRL_OPTION") | place(1, "HFH_PORT_CTRL_ENABLE");
    @(negedge clk);
    penable = 1'b1;
    wait_cycles(3);
    if (pready !== 1'b0) fail("PREADY high in reset");
    rst_n = 1'b1;
    do @(posedge clk); while (!pready);
    expect_eq("held PORT_CTRL refused", pslverr, 1);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_reg(16'(h("HFH_STATUS")), status);
    expect_eq("held PORT_CTRL rule", field(status, "HFH_STATUS_PORT_RULE"),
              h("HFH_PORT_RULE_OPTION"));
    expect_eq("held PORT_CTRL port", field(status, "HFH_STATUS_PORT"), 2);
    check_reg("held PORT_CTRL not written", port_reg(2, "HFH_PORT_CTRL_OFFSET"), 0);

    // and the block works again
    base_setup(1'b0);
    base_table();
    switch_and_check(1'b0);
  endtask

  // FLOW READ PORTS
  // Requests are driven at the falling edge and the data is taken one clock later.
  task automatic read_ul_fmt(input int reader, input int flow, output hfh_ul_flow_fmt_t data);
    ul_fmt_req[reader]  = 1'b1;
    ul_fmt_flow[reader] = FLOW_W'(flow);
    @(negedge clk);
    ul_fmt_req[reader]  = 1'b0;
    ul_fmt_flow[reader] = FLOW_W'($urandom);
    data = ul_fmt[reader];
  endtask

  task automatic read_dl_fmt(input int reader, input int flow, output hfh_dl_flow_fmt_t data);
    dl_fmt_req[reader]  = 1'b1;
    dl_fmt_flow[reader] = FLOW_W'(flow);
    @(negedge clk);
    dl_fmt_req[reader]  = 1'b0;
    dl_fmt_flow[reader] = FLOW_W'($urandom);
    data = dl_fmt[reader];
  endtask

  task automatic read_ul_offset(input int copy, input int flow, output hfh_ul_flow_offset_t data);
    ul_offset_req  = 1'b1;
    ul_offset_copy = 1'(copy);
    ul_offset_flow = FLOW_W'(flow);
    @(negedge clk);
    ul_offset_req = 1'b0;
    data = ul_offset;
  endtask

  task automatic read_table_entry(input int copy, input int index, output hfh_table_entry_t data);
    pl_table_req   = 1'b1;
    pl_table_copy  = 1'(copy);
    pl_table_index = TABLE_IDX_W'(index);
    @(negedge clk);
    pl_table_req = 1'b0;
    data = pl_table_entry;
  endtask

  typedef struct {
    bit          enable;
    int unsigned port;
    int unsigned width;
    int unsigned samples;
    int unsigned n_log2;
    bit          compressed;
    int unsigned mantissa;
    int unsigned budget;
    int unsigned slot_bytes;
    int unsigned map_base;
    int unsigned map_size;
    int unsigned seq_window;
  } full_flow_t;

  function automatic logic [31:0] format_word(input full_flow_t f);
    return place(f.enable, "HFH_FLOW_ENABLE") | place(f.compressed, "HFH_FLOW_COMPRESSED")
         | place(f.port, "HFH_FLOW_PORT") | place(f.width, "HFH_FLOW_WIDTH")
         | place(f.samples, "HFH_FLOW_SAMPLES") | place(f.n_log2, "HFH_FLOW_N_LOG2")
         | place(f.mantissa, "HFH_FLOW_MANTISSA");
  endfunction

  // Uncompressed formats with every other field random, written disabled first
  function automatic full_flow_t random_full_flow();
    full_flow_t f;
    f.enable     = 1'b1;
    f.port       = $urandom_range(3);
    f.width      = $urandom_range(20, 8);
    f.samples    = $urandom_range(511, 1);
    f.n_log2     = $urandom_range(4);
    f.compressed = 1'b0;
    f.mantissa   = $urandom_range(31);
    f.budget     = $urandom_range(255);
    f.slot_bytes = $urandom_range(16383);
    f.map_base   = $urandom_range(2047);
    f.map_size   = $urandom_range(2047);
    f.seq_window = $urandom_range(65535);
    return f;
  endfunction

  task automatic write_full_flow(input bit downlink, input int flow, input full_flow_t f);
    if (downlink) begin
      write_reg(flow_reg(1, flow, "HFH_DL_SLOT_OFFSET"), place(f.slot_bytes, "HFH_DL_SLOT_BYTES"));
      write_reg(flow_reg(1, flow, "HFH_DL_MAP_OFFSET"), place(f.map_base, "HFH_DL_MAP_BASE")
                                                        | place(f.map_size, "HFH_DL_MAP_SIZE"));
      write_reg(flow_reg(1, flow, "HFH_DL_SEQ_OFFSET"), place(f.seq_window, "HFH_DL_SEQ_WINDOW"));
    end else begin
      write_reg(flow_reg(0, flow, "HFH_UL_BUDGET_OFFSET"), place(f.budget, "HFH_UL_BUDGET_VALUE"));
    end
    write_reg(flow_reg(downlink, flow, "HFH_FLOW_FORMAT_OFFSET"), format_word(f));
  endtask

  task automatic check_ul_ports(input int flow, input full_flow_t f);
    hfh_ul_flow_fmt_t data;
    for (int reader = 0; reader < UL_FMT_READERS; reader++) begin
      string name;
      name = $sformatf("UL flow %0d reader %0d", flow, reader);
      read_ul_fmt(reader, flow, data);
      expect_eq({name, " width"}, data.width, f.width);
      expect_eq({name, " samples"}, data.samples, f.samples);
      expect_eq({name, " compressed"}, data.compressed, f.compressed);
      if (f.compressed) expect_eq({name, " mantissa"}, data.mantissa, f.mantissa);
      expect_eq({name, " budget"}, data.budget, f.budget);
    end
    expect_eq($sformatf("UL flow %0d enable", flow), ul_flow_ctl[flow].enable, f.enable);
    expect_eq($sformatf("UL flow %0d port", flow), ul_flow_ctl[flow].port, f.port);
    expect_eq($sformatf("UL flow %0d n_log2", flow), ul_flow_ctl[flow].n_log2, f.n_log2);
  endtask

  task automatic check_dl_ports(input int flow, input full_flow_t f);
    hfh_dl_flow_fmt_t data;
    for (int reader = 0; reader < DL_FMT_READERS; reader++) begin
      string name;
      name = $sformatf("DL flow %0d reader %0d", flow, reader);
      read_dl_fmt(reader, flow, data);
      expect_eq({name, " width"}, data.width, f.width);
      expect_eq({name, " samples"}, data.samples, f.samples);
      expect_eq({name, " compressed"}, data.compressed, f.compressed);
      if (f.compressed) expect_eq({name, " mantissa"}, data.mantissa, f.mantissa);
      expect_eq({name, " slot bytes"}, data.slot_bytes, f.slot_bytes);
      if ((reader == DL_FMT_SWEEP) || (reader == DL_FMT_FLUSH)) begin
        expect_eq({name, " map base"}, data.map_base, f.map_base);
      end else begin
        expect_eq({name, " map base"}, data.map_base, 0);
      end
      expect_eq({name, " map size"}, data.map_size, f.map_size);
      expect_eq({name, " sequence window"}, data.seq_window, f.seq_window);
    end
    expect_eq($sformatf("DL flow %0d enable", flow), dl_flow_ctl[flow].enable, f.enable);
    expect_eq($sformatf("DL flow %0d port", flow), dl_flow_ctl[flow].port, f.port);
    expect_eq($sformatf("DL flow %0d n_log2", flow), dl_flow_ctl[flow].n_log2, f.n_log2);
    expect_eq($sformatf("DL flow %0d map base out", flow), dl_map_base[flow], f.map_base);
  endtask

  task automatic test_read_ports();
    full_flow_t          model [2][NUM_FLOWS];
    hfh_table_entry_t    entry;
    hfh_ul_flow_offset_t offset;

    // every flow of both directions, then read back on every reader
    for (int downlink = 0; downlink < 2; downlink++) begin
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        model[downlink][flow] = random_full_flow();
        model[downlink][flow].enable = flow % 3 != 0;
        write_full_flow(downlink, flow, model[downlink][flow]);
      end
    end
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      check_ul_ports(flow, model[0][flow]);
      check_dl_ports(flow, model[1][flow]);
    end

    // The broadcast enable follows a write that sets it with the format one cycle late.
    write_reg(flow_reg(0, 3, "HFH_FLOW_FORMAT_OFFSET"), format_word(model[0][3]) | 1);
    expect_eq("UL enable after the write", ul_flow_ctl[3].enable, 1);
    write_reg(flow_reg(0, 3, "HFH_FLOW_FORMAT_OFFSET"), format_word(model[0][3]) & ~32'd1);
    expect_eq("UL enable after clearing", ul_flow_ctl[3].enable, 0);
    model[0][3].enable = 1'b0;

    // offsets and table entries of a checked table
    foreach (flows[d, f]) flows[d][f] = '{default: 0};
    for (int downlink = 0; downlink < 2; downlink++) begin
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        write_reg(flow_reg(downlink, flow, "HFH_FLOW_FORMAT_OFFSET"),
                  format_word(model[downlink][flow]) & ~32'd1);
        write_reg(flow_reg(downlink, flow, "HFH_FLOW_FORMAT_OFFSET"), 0);
      end
      base_setup(downlink);
      base_table();
      switch_and_check(downlink);
    end
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      bit          mapped = 1'b0;
      int unsigned at = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int step = 0; step < table_ranges[port].count; step++) begin
          int unsigned i = table_ranges[port].first + step;
          if (table_entries[i].flow == flow) begin
            mapped = 1'b1;
            at = resolved[i];
          end
        end
      end
      read_ul_offset(1, flow, offset);
      expect_eq($sformatf("UL flow %0d mapped port", flow), offset.mapped, mapped);
      if (mapped) expect_eq($sformatf("UL flow %0d offset port", flow), offset.offset, at);
      read_ul_offset(0, flow, offset);
      expect_eq($sformatf("UL flow %0d mapped in the old copy", flow), offset.mapped, 0);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int step = 0; step < table_ranges[port].count; step++) begin
        int unsigned i = table_ranges[port].first + step;
        read_table_entry(1, i, entry);
        expect_eq($sformatf("DL entry %0d flow port", i), entry.flow, table_entries[i].flow);
        expect_eq($sformatf("DL entry %0d offset port", i), entry.offset, resolved[i]);
      end
    end
  endtask

  // COMPRESSED MESSAGE SIZE
  // Message data bytes by the size formulas, compressed against uncompressed
  function automatic bit expands(input int unsigned width, input int unsigned samples,
                                 input int unsigned n_log2, input int unsigned mantissa);
    int unsigned total;
    int unsigned blocks;
    int unsigned rest;
    int unsigned compressed_bytes;
    int unsigned plain_bytes;
    total = samples << n_log2;
    blocks = total / 12;
    rest = total % 12;
    compressed_bytes = blocks * (1 + 3 * mantissa) + (rest != 0 ? 1 + (2 * rest * mantissa + 7) / 8
                                                                : 0);
    plain_bytes = (2 * width * total + 7) / 8;
    return compressed_bytes > plain_bytes;
  endfunction

  function automatic logic [31:0] compressed_format(input int unsigned port, input int unsigned width,
                                                    input int unsigned samples,
                                                    input int unsigned n_log2,
                                                    input int unsigned mantissa);
    return place(1, "HFH_FLOW_COMPRESSED") | place(port, "HFH_FLOW_PORT")
         | place(width, "HFH_FLOW_WIDTH") | place(samples, "HFH_FLOW_SAMPLES")
         | place(n_log2, "HFH_FLOW_N_LOG2") | place(mantissa, "HFH_FLOW_MANTISSA");
  endfunction

  // Writes a format to a disabled flow and checks PSLVERR, STATUS and the stored value.
  task automatic size_case(input bit downlink, input int flow, input logic [31:0] value,
                           input bit refused, inout logic [31:0] stored);
    logic [31:0] status;
    logic [15:0] format;
    format = flow_reg(downlink, flow, "HFH_FLOW_FORMAT_OFFSET");
    write_reg(format, value, refused);
    read_reg(16'(h("HFH_STATUS")), status);
    expect_eq($sformatf("flow rule of 0x%08h", value), field(status, "HFH_STATUS_FLOW_RULE"),
              refused ? h("HFH_FLOW_RULE_EXPANDS") : h("HFH_FLOW_RULE_NONE"));
    expect_eq("flow of the rule", field(status, "HFH_STATUS_FLOW"), flow);
    expect_eq("direction of the rule", field(status, "HFH_STATUS_FLOW_DL"), downlink);
    if (!refused) stored = value;
    check_reg($sformatf("format after 0x%08h", value), format, stored);
  endtask

  task automatic test_compression_size();
    for (int downlink = 0; downlink < 2; downlink++) begin
      logic [31:0] stored = '0;
      int          flow = 20 + downlink;

      // full blocks, M from w - 1 up
      size_case(downlink, flow, compressed_format(0, 12, 12, 0, 11), 1'b0, stored);
      size_case(downlink, flow, compressed_format(0, 12, 12, 0, 12), 1'b1, stored);
      size_case(downlink, flow, compressed_format(0, 12, 12, 0, 13), 1'b1, stored);
      size_case(downlink, flow, compressed_format(0, 12, 12, 0, 16), 1'b1, stored);
      size_case(downlink, flow, compressed_format(0, 16, 6, 2, 15), 1'b0, stored);
      size_case(downlink, flow, compressed_format(0, 16, 6, 2, 16), 1'b1, stored);
      size_case(downlink, flow, compressed_format(0, 9, 24, 4, 8), 1'b0, stored);
      size_case(downlink, flow, compressed_format(0, 9, 24, 4, 9), 1'b1, stored);

      // w = 8 is never compressed
      size_case(downlink, flow, compressed_format(0, 8, 12, 0, 8), 1'b1, stored);

      // short last block, equal sizes accepted and one byte more refused
      size_case(downlink, flow, compressed_format(1, 9, 3, 0, 8), 1'b0, stored);
      size_case(downlink, flow, compressed_format(1, 10, 2, 0, 9), 1'b1, stored);
      size_case(downlink, flow, compressed_format(1, 11, 1, 0, 10), 1'b1, stored);
      size_case(downlink, flow, compressed_format(1, 9, 1, 2, 8), 1'b0, stored);
      size_case(downlink, flow, compressed_format(1, 10, 1, 1, 9), 1'b1, stored);

      // random formats against the formulas
      repeat (60) begin
        int unsigned width    = $urandom_range(20, 8);
        int unsigned samples  = $urandom_range(511, 1);
        int unsigned n_log2   = $urandom_range(4);
        int unsigned mantissa = $urandom_range(16, 8);
        size_case(downlink, flow, compressed_format($urandom_range(3), width, samples, n_log2,
                                                    mantissa),
                  expands(width, samples, n_log2, mantissa), stored);
      end

      // The outcome depends only on the written format, whatever came before it.
      repeat (30) begin
        int unsigned width    = $urandom_range(20, 9);
        int unsigned samples  = $urandom_range(40, 1);
        int unsigned n_log2   = $urandom_range(4);
        int unsigned mantissa = $urandom_range(16, 8);
        logic [31:0] target;
        bit          refused;
        target  = compressed_format(2, width, samples, n_log2, mantissa);
        refused = expands(width, samples, n_log2, mantissa);
        for (int order = 0; order < 3; order++) begin
          logic [31:0] previous;
          unique case (order)
            0: previous = target & ~h("HFH_FLOW_COMPRESSED_MASK");
            1: previous = compressed_format(2, 20, samples, n_log2, mantissa);
            default: previous = compressed_format(2, width, 1, 0, 8) & ~h("HFH_FLOW_COMPRESSED_MASK");
          endcase
          size_case(downlink, flow, previous, 1'b0, stored);
          size_case(downlink, flow, target, refused, stored);
        end
      end

      // an enabled compressed flow is disabled without a refusal
      size_case(downlink, flow, compressed_format(3, 14, 12, 1, 12) | 1, 1'b0, stored);
      size_case(downlink, flow, compressed_format(3, 14, 12, 1, 12), 1'b0, stored);
      write_reg(flow_reg(downlink, flow, "HFH_FLOW_FORMAT_OFFSET"), 0);
    end
  endtask

  task automatic run_test(input string name);
    unique case (name)
      "reset_values":        test_reset_values();
      "access_types":        test_access_types();
      "unmapped":            test_unmapped();
      "locks":               test_locks();
      "compression":         test_compression();
      "read_ports":          test_read_ports();
      "compression_size":    test_compression_size();
      "port_rules":          test_port_rules();
      "port_random":         test_port_random();
      "table_rules":         test_table_rules();
      "table_random":        test_table_random();
      "switch_ul":           test_switch_ul();
      "switch_dl":           test_switch_dl();
      "counters":            test_counters(1'b0, 1'b0);
      "counters_hot":        test_counters(1'b1, 1'b0);
      "counters_burst":      test_counters_burst();
      "counters_worst":      test_counters_worst();
      "counters_ul_worst":   test_counters_ul_worst();
      "counter_clear":       test_counter_clear();
      "irq":                 test_irq();
      "cw_registers":        test_cw_registers();
      "cw_counters":         test_cw_counters();
      "cw_error":            test_cw_error();
      "datapath_resets":     test_datapath_resets();
      "reset_mid_operation": test_reset_mid_operation();
      "ul_clear_in_flight":  test_ul_clear_in_flight();
      default:               fail({"unknown test ", name});
    endcase
  endtask

  // WATCHDOG
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_values";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_header();
    build_known_ids();
    build_specs();
    apply_reset();
    run_test(test_name);
    wait_cycles(5);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
