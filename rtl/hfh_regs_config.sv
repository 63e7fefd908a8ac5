// Ethernet, port and flow configuration registers with their write locks.
module hfh_regs_config
  import hfh_pkg::*;
#(
  parameter bit COMPRESSION = 1'b0,
  parameter bit CW_TUNNEL = 1'b0
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  // REGISTER BUS
  input  logic                                  bus_write,
  input  logic [APB_ADDR_W-1:0]                 bus_addr,
  input  logic [APB_DATA_W-1:0]                 bus_wdata,
  output logic                                  cfg_hit,
  output logic                                  cfg_error,
  output logic [APB_DATA_W-1:0]                 cfg_rdata,
  output logic [1:0]                            port_rule,   // last PORT_CTRL write
  output logic [PORT_W-1:0]                     port_rule_index,

  // CONFIGURATION
  input  logic [NUM_FLOWS-1:0]                  pb_regs_flow_busy,
  output hfh_eth_cfg_t                          regs_eth_cfg,
  output hfh_port_cfg_t    [NUM_PORTS-1:0]      regs_port_cfg,
  output hfh_ul_flow_cfg_t [NUM_FLOWS-1:0]      regs_ul_flow_cfg,
  output hfh_dl_flow_cfg_t [NUM_FLOWS-1:0]      regs_dl_flow_cfg,
  output hfh_cw_cfg_t      [NUM_PORTS-1:0]      regs_cw_cfg
);

  // REGISTER OFFSETS
  localparam logic [5:0] ETH_DEST_MAC_LO = 6'd0;
  localparam logic [5:0] ETH_DEST_MAC_HI = 6'd1;
  localparam logic [5:0] ETH_SRC_MAC_LO = 6'd2;
  localparam logic [5:0] ETH_SRC_MAC_HI = 6'd3;
  localparam logic [5:0] ETH_LOCAL_MAC_LO = 6'd4;
  localparam logic [5:0] ETH_LOCAL_MAC_HI = 6'd5;
  localparam logic [5:0] ETH_VLAN = 6'd6;
  localparam logic [5:0] ETH_ETHERTYPE = 6'd7;
  localparam logic [5:0] ETH_ECPRI = 6'd8;
  localparam logic [5:0] ETH_MAX_DATA = 6'd9;

  localparam logic [1:0] PORT_CTRL = 2'd0;
  localparam logic [1:0] PORT_UL_RING = 2'd1;
  localparam logic [1:0] PORT_TX_OFFSET = 2'd2;
  localparam logic [1:0] PORT_SUBCHANNEL2 = 2'd3;

  localparam logic [1:0] CW_NS_LOW = 2'd0;
  localparam logic [1:0] CW_NS_HIGH = 2'd1;
  localparam logic [1:0] CW_CTRL = 2'd2;

  localparam logic [1:0] FLOW_FORMAT = 2'd0;
  localparam logic [1:0] FLOW_BUDGET_SLOT = 2'd1;
  localparam logic [1:0] FLOW_MAP = 2'd2;
  localparam logic [1:0] FLOW_SEQ = 2'd3;

  localparam logic [OPTION_W-1:0] OPTION_MAX = 4'd11;
  localparam int unsigned DL_FIRST_PAGE = 136;  // uplink rings lie below
  localparam int unsigned MAX_UNITS = 96;
  localparam logic [WIDTH_W-1:0] MANTISSA_MIN = 5'd8;
  localparam logic [WIDTH_W-1:0] MANTISSA_MAX = 5'd16;
  localparam int unsigned MAX_DATA_FIELD_LIMIT = 9000;

  // Flow format fields shared by both directions
  typedef struct packed {
    logic                 enable;
    logic                 compressed;
    logic [PORT_W-1:0]    port;
    logic [WIDTH_W-1:0]   width;
    logic [NLOG_W-1:0]    n_log2;
    logic [SAMPLES_W-1:0] samples;
    logic [WIDTH_W-1:0]   mantissa;
  } flow_format_t;

  // Reserved bits of the register are dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic flow_format_t format_unpack(input logic [APB_DATA_W-1:0] data);
    format_unpack.enable     = data[0];
    format_unpack.compressed = data[1];
    format_unpack.port       = data[3:2];
    format_unpack.width      = data[8:4];
    format_unpack.n_log2     = data[11:9];
    format_unpack.samples    = data[24:16];
    format_unpack.mantissa   = data[29:25];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [APB_DATA_W-1:0] format_pack(input flow_format_t format);
    format_pack        = '0;
    format_pack[0]     = format.enable;
    format_pack[1]     = format.compressed;
    format_pack[3:2]   = format.port;
    format_pack[8:4]   = format.width;
    format_pack[11:9]  = format.n_log2;
    format_pack[24:16] = format.samples;
    format_pack[29:25] = format.mantissa;
  endfunction

  // ADDRESS DECODE
  logic                   eth_sel;
  logic                   port_sel;
  logic                   cw_sel;
  logic                   ul_flow_sel;
  logic                   dl_flow_sel;
  logic [5:0]             eth_reg;
  logic [PORT_W-1:0]      port_index;
  logic [1:0]             port_reg;
  logic [FLOW_W-1:0]      flow_index;
  logic [1:0]             flow_reg;

  assign eth_reg    = bus_addr[7:2];
  assign port_index = bus_addr[5:4];
  assign port_reg   = bus_addr[3:2];
  assign flow_index = bus_addr[9:4];
  assign flow_reg   = bus_addr[3:2];

  assign eth_sel     = (bus_addr[15:8] == 8'h01) && (bus_addr[1:0] == 2'b00) && (eth_reg <= ETH_MAX_DATA);
  assign port_sel    = (bus_addr[15:6] == 10'h008) && (bus_addr[1:0] == 2'b00);
  assign cw_sel      = CW_TUNNEL && (bus_addr[15:6] == 10'h00C) && (bus_addr[1:0] == 2'b00)
                    && (port_reg != 2'd3);
  assign ul_flow_sel = (bus_addr[15:10] == 6'h04) && (bus_addr[1:0] == 2'b00) && !flow_reg[1];
  assign dl_flow_sel = (bus_addr[15:10] == 6'h08) && (bus_addr[1:0] == 2'b00);
  assign cfg_hit     = eth_sel || port_sel || cw_sel || ul_flow_sel || dl_flow_sel;

  // SELECTED ENTRIES
  hfh_port_cfg_t    port_cur;
  hfh_ul_flow_cfg_t ul_cur;
  hfh_dl_flow_cfg_t dl_cur;
  flow_format_t     ul_cur_format;
  flow_format_t     dl_cur_format;
  flow_format_t     new_format;
  logic             dl_cur_busy;

  assign port_cur    = regs_port_cfg[port_index];
  assign ul_cur      = regs_ul_flow_cfg[flow_index];
  assign dl_cur      = regs_dl_flow_cfg[flow_index];
  assign dl_cur_busy = pb_regs_flow_busy[flow_index];
  assign new_format  = format_unpack(bus_wdata);

  always_comb begin
    ul_cur_format.enable     = ul_cur.enable;
    ul_cur_format.compressed = ul_cur.compressed;
    ul_cur_format.port       = ul_cur.port;
    ul_cur_format.width      = ul_cur.width;
    ul_cur_format.n_log2     = ul_cur.n_log2;
    ul_cur_format.samples    = ul_cur.samples;
    ul_cur_format.mantissa   = ul_cur.mantissa;
    dl_cur_format.enable     = dl_cur.enable;
    dl_cur_format.compressed = dl_cur.compressed;
    dl_cur_format.port       = dl_cur.port;
    dl_cur_format.width      = dl_cur.width;
    dl_cur_format.n_log2     = dl_cur.n_log2;
    dl_cur_format.samples    = dl_cur.samples;
    dl_cur_format.mantissa   = dl_cur.mantissa;
  end

  // WRITE CHECKS
  logic ul_format_changed;
  logic dl_format_changed;
  logic eth_error;
  logic port_error;
  logic ul_flow_error;
  logic dl_flow_error;

  // ENABLE may change on a locked flow, so it is left out of the comparison.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic format_differs(input flow_format_t a, input flow_format_t b);
    format_differs = (a.compressed != b.compressed) || (a.port != b.port)
                  || (a.width != b.width) || (a.n_log2 != b.n_log2)
                  || (a.samples != b.samples) || (a.mantissa != b.mantissa);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign ul_format_changed = format_differs(new_format, ul_cur_format);
  assign dl_format_changed = format_differs(new_format, dl_cur_format);

  // Compression is refused in a build without it, and M only matters when it is set.
  logic format_illegal;

  assign format_illegal = new_format.compressed
                       && (!COMPRESSION || (new_format.mantissa < MANTISSA_MIN)
                           || (new_format.mantissa > MANTISSA_MAX));

  always_comb begin
    eth_error = 1'b0;
    if (eth_reg == ETH_MAX_DATA) begin
      eth_error = (bus_wdata[FRAME_LEN_W-1:0] < FRAME_LEN_W'(MIN_DATA_FIELD))
               || (bus_wdata[FRAME_LEN_W-1:0] > FRAME_LEN_W'(MAX_DATA_FIELD_LIMIT));
    end
  end

  // PORT ENABLE RULES
  localparam logic [1:0] PORT_RULE_NONE = 2'd0;
  localparam logic [1:0] PORT_RULE_OPTION = 2'd1;
  localparam logic [1:0] PORT_RULE_RING = 2'd2;
  localparam logic [1:0] PORT_RULE_UNITS = 2'd3;
  localparam int unsigned RING_BYTES_W = IQ_BYTE_W + UL_RING_W;
  localparam int unsigned UNITS_W = MULT_W + PORT_W;

  logic                      new_enable;
  logic [OPTION_W-1:0]       new_option;
  logic                      option_bad;
  logic [RING_BYTES_W-1:0]   ring_bytes;
  logic [RING_BYTES_W:0]     ring_room;  // bytes below the pool from the ring base
  logic                      ring_bad;
  logic [UNITS_W-1:0]        other_units;
  logic [UNITS_W-1:0]        total_units;
  logic                      units_bad;
  logic [1:0]                ctrl_rule;

  assign new_enable = bus_wdata[0];
  assign new_option = bus_wdata[7:4];
  assign option_bad = (new_option > OPTION_MAX)
                   || (port_cur.enable && (new_option != port_cur.option));

  // The ring takes ceil(15mR / 256) pages, so it fits when 15mR <= 256 x (pages left).
  assign ring_bytes = RING_BYTES_W'(option_iq_bytes(new_option))
                    * RING_BYTES_W'(port_cur.ul_ring_bfs);
  assign ring_room  = (port_cur.ul_ring_base > PAGE_W'(DL_FIRST_PAGE)) ? '0
                    : (RING_BYTES_W + 1)'(PAGE_W'(DL_FIRST_PAGE) - port_cur.ul_ring_base) << 8;
  assign ring_bad   = (port_cur.ul_ring_base > PAGE_W'(DL_FIRST_PAGE))
                   || ({1'b0, ring_bytes} > ring_room);

  always_comb begin
    other_units = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (regs_port_cfg[port].enable && (port_index != PORT_W'(port))) begin
        other_units = other_units + UNITS_W'(option_mult(regs_port_cfg[port].option));
      end
    end
  end

  assign total_units = other_units + UNITS_W'(option_mult(new_option));
  assign units_bad   = total_units > UNITS_W'(MAX_UNITS);

  always_comb begin
    if (option_bad) begin
      ctrl_rule = PORT_RULE_OPTION;
    end else if (new_enable && ring_bad) begin
      ctrl_rule = PORT_RULE_RING;
    end else if (new_enable && units_bad) begin
      ctrl_rule = PORT_RULE_UNITS;
    end else begin
      ctrl_rule = PORT_RULE_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rule       <= PORT_RULE_NONE;
      port_rule_index <= '0;
    end else if (bus_write && port_sel && (port_reg == PORT_CTRL)) begin
      port_rule       <= ctrl_rule;
      port_rule_index <= port_index;
    end
  end

  always_comb begin
    port_error = 1'b0;
    case (port_reg)
      PORT_CTRL:      port_error = (ctrl_rule != PORT_RULE_NONE);
      PORT_UL_RING:   port_error = port_cur.enable;
      PORT_TX_OFFSET: port_error = (bus_wdata[TX_OFFSET_W-1:0] >= TX_OFFSET_W'(RF_CYCLES));
      default:        port_error = 1'b0;
    endcase
  end

  always_comb begin
    if (flow_reg == FLOW_FORMAT) begin
      ul_flow_error = format_illegal || (ul_cur.enable && ul_format_changed);
      dl_flow_error = format_illegal || dl_cur_busy || (dl_cur.enable && dl_format_changed);
    end else begin
      ul_flow_error = ul_cur.enable;
      dl_flow_error = dl_cur_busy || dl_cur.enable;
    end
  end

  // The tunnel selection is locked while its port is enabled.
  assign cfg_error = (eth_sel && eth_error) || (port_sel && port_error)
                  || (cw_sel && port_cur.enable) || (ul_flow_sel && ul_flow_error)
                  || (dl_flow_sel && dl_flow_error);

  // WRITE ENABLES
  logic                 eth_write;
  logic [NUM_PORTS-1:0] port_write;
  logic [NUM_FLOWS-1:0] ul_flow_write;
  logic [NUM_FLOWS-1:0] dl_flow_write;

  assign eth_write = bus_write && eth_sel && !eth_error;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_write[port] = bus_write && port_sel && !port_error && (port_index == PORT_W'(port));
    end
    for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
      ul_flow_write[f] = bus_write && ul_flow_sel && !ul_flow_error
                         && (flow_index == FLOW_W'(f));
      dl_flow_write[f] = bus_write && dl_flow_sel && !dl_flow_error
                         && (flow_index == FLOW_W'(f));
    end
  end

  // ETHERNET REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_eth_cfg                <= '0;
      regs_eth_cfg.ethertype      <= 16'hAEFE;
      regs_eth_cfg.revision       <= 4'd1;
      regs_eth_cfg.type_iq        <= 8'h80;
      regs_eth_cfg.type_cw        <= 8'h81;
      regs_eth_cfg.max_data_field <= FRAME_LEN_W'(1500);
    end else if (eth_write) begin
      case (eth_reg)
        ETH_DEST_MAC_LO:  regs_eth_cfg.dest_mac[31:0]   <= bus_wdata;
        ETH_DEST_MAC_HI:  regs_eth_cfg.dest_mac[47:32]  <= bus_wdata[15:0];
        ETH_SRC_MAC_LO:   regs_eth_cfg.src_mac[31:0]    <= bus_wdata;
        ETH_SRC_MAC_HI:   regs_eth_cfg.src_mac[47:32]   <= bus_wdata[15:0];
        ETH_LOCAL_MAC_LO: regs_eth_cfg.local_mac[31:0]  <= bus_wdata;
        ETH_LOCAL_MAC_HI: regs_eth_cfg.local_mac[47:32] <= bus_wdata[15:0];
        ETH_VLAN: begin
          regs_eth_cfg.vlan_tci      <= bus_wdata[15:0];
          regs_eth_cfg.vlan_enable   <= bus_wdata[16];
          regs_eth_cfg.rx_vlan_check <= bus_wdata[17];
        end
        ETH_ETHERTYPE: regs_eth_cfg.ethertype <= bus_wdata[15:0];
        ETH_ECPRI: begin
          regs_eth_cfg.revision <= bus_wdata[3:0];
          regs_eth_cfg.type_iq  <= bus_wdata[15:8];
          regs_eth_cfg.type_cw  <= bus_wdata[23:16];
        end
        default: regs_eth_cfg.max_data_field <= bus_wdata[FRAME_LEN_W-1:0];
      endcase
    end
  end

  // PORT REGISTERS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_port_cfg[port] <= '0;
      end else if (port_write[port]) begin
        unique case (port_reg)
          PORT_CTRL: begin
            regs_port_cfg[port].enable <= bus_wdata[0];
            regs_port_cfg[port].option <= bus_wdata[7:4];
          end
          PORT_UL_RING: begin
            regs_port_cfg[port].ul_ring_base <= bus_wdata[PAGE_W-1:0];
            regs_port_cfg[port].ul_ring_bfs  <= bus_wdata[16+:UL_RING_W];
          end
          PORT_TX_OFFSET: regs_port_cfg[port].tx_offset <= bus_wdata[TX_OFFSET_W-1:0];
          PORT_SUBCHANNEL2: regs_port_cfg[port].subchannel2 <= bus_wdata;
        endcase
      end
    end
  end

  // CONTROL-WORD TUNNEL REGISTERS
  logic [NUM_PORTS-1:0][CW_NS_COUNT-1:1] cw_ns;  // Ns 0 is never tunneled
  logic [NUM_PORTS-1:0][CW_XS_COUNT-1:0] cw_xs;
  logic [NUM_PORTS-1:0][SEQ_W-1:0]       cw_seq_window;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cw
    if (CW_TUNNEL) begin : g_store
      logic write;

      assign write = bus_write && cw_sel && !port_cur.enable
                  && (port_index == PORT_W'(unsigned'(port)));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cw_ns[port]         <= '0;
          cw_xs[port]         <= '0;
          cw_seq_window[port] <= '0;
        end else if (write) begin
          case (port_reg)
            CW_NS_LOW:  cw_ns[port][31:1] <= bus_wdata[31:1];
            CW_NS_HIGH: cw_ns[port][CW_NS_COUNT-1:32] <= bus_wdata;
            CW_CTRL: begin
              cw_xs[port]         <= bus_wdata[CW_XS_COUNT-1:0];
              cw_seq_window[port] <= bus_wdata[16+:SEQ_W];
            end
            default: ;
          endcase
        end
      end
    end else begin : g_none
      assign cw_ns[port]         = '0;
      assign cw_xs[port]         = '0;
      assign cw_seq_window[port] = '0;
    end

    assign regs_cw_cfg[port].active     = regs_port_cfg[port].enable
                                       && option_valid(regs_port_cfg[port].option)
                                       && (cw_ns[port] != '0) && (cw_xs[port] != '0);
    assign regs_cw_cfg[port].ns_select  = {cw_ns[port], 1'b0};
    assign regs_cw_cfg[port].xs_select  = cw_xs[port];
    assign regs_cw_cfg[port].seq_window = cw_seq_window[port];
  end

  // FLOW REGISTERS
  hfh_ul_flow_cfg_t [NUM_FLOWS-1:0] ul_flow_q;
  hfh_dl_flow_cfg_t [NUM_FLOWS-1:0] dl_flow_q;

  for (genvar f = 0; f < NUM_FLOWS; f++) begin : g_flow
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ul_flow_q[f] <= '0;
      end else if (ul_flow_write[f]) begin
        if (flow_reg == FLOW_FORMAT) begin
          ul_flow_q[f].enable     <= new_format.enable;
          ul_flow_q[f].compressed <= new_format.compressed;
          ul_flow_q[f].port       <= new_format.port;
          ul_flow_q[f].width      <= new_format.width;
          ul_flow_q[f].n_log2     <= new_format.n_log2;
          ul_flow_q[f].samples    <= new_format.samples;
          ul_flow_q[f].mantissa   <= new_format.mantissa;
        end else begin
          ul_flow_q[f].budget <= bus_wdata[BUDGET_W-1:0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dl_flow_q[f] <= '0;
      end else if (dl_flow_write[f]) begin
        unique case (flow_reg)
          FLOW_FORMAT: begin
            dl_flow_q[f].enable     <= new_format.enable;
            dl_flow_q[f].compressed <= new_format.compressed;
            dl_flow_q[f].port       <= new_format.port;
            dl_flow_q[f].width      <= new_format.width;
            dl_flow_q[f].n_log2     <= new_format.n_log2;
            dl_flow_q[f].samples    <= new_format.samples;
            dl_flow_q[f].mantissa   <= new_format.mantissa;
          end
          FLOW_BUDGET_SLOT: dl_flow_q[f].slot_bytes <= bus_wdata[MSG_BYTE_W-1:0];
          FLOW_MAP: begin
            dl_flow_q[f].map_base <= bus_wdata[MAP_W-1:0];
            dl_flow_q[f].map_size <= bus_wdata[16+:MAP_W];
          end
          FLOW_SEQ: dl_flow_q[f].seq_window <= bus_wdata[SEQ_W-1:0];
        endcase
      end
    end
  end

  // A build without compression refuses COMPRESSED, so its flops are left unused.
  always_comb begin
    regs_ul_flow_cfg = ul_flow_q;
    regs_dl_flow_cfg = dl_flow_q;
    for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
      regs_ul_flow_cfg[f].compressed = COMPRESSION && ul_flow_q[f].compressed;
      regs_dl_flow_cfg[f].compressed = COMPRESSION && dl_flow_q[f].compressed;
    end
  end

  // READ DATA
  logic [APB_DATA_W-1:0] eth_rdata;
  logic [APB_DATA_W-1:0] port_rdata;
  logic [APB_DATA_W-1:0] cw_rdata;
  logic [APB_DATA_W-1:0] ul_flow_rdata;
  logic [APB_DATA_W-1:0] dl_flow_rdata;

  always_comb begin
    eth_rdata = '0;
    case (eth_reg)
      ETH_DEST_MAC_LO:  eth_rdata = regs_eth_cfg.dest_mac[31:0];
      ETH_DEST_MAC_HI:  eth_rdata[15:0] = regs_eth_cfg.dest_mac[47:32];
      ETH_SRC_MAC_LO:   eth_rdata = regs_eth_cfg.src_mac[31:0];
      ETH_SRC_MAC_HI:   eth_rdata[15:0] = regs_eth_cfg.src_mac[47:32];
      ETH_LOCAL_MAC_LO: eth_rdata = regs_eth_cfg.local_mac[31:0];
      ETH_LOCAL_MAC_HI: eth_rdata[15:0] = regs_eth_cfg.local_mac[47:32];
      ETH_VLAN: begin
        eth_rdata[15:0] = regs_eth_cfg.vlan_tci;
        eth_rdata[16]   = regs_eth_cfg.vlan_enable;
        eth_rdata[17]   = regs_eth_cfg.rx_vlan_check;
      end
      ETH_ETHERTYPE: eth_rdata[15:0] = regs_eth_cfg.ethertype;
      ETH_ECPRI: begin
        eth_rdata[3:0]   = regs_eth_cfg.revision;
        eth_rdata[15:8]  = regs_eth_cfg.type_iq;
        eth_rdata[23:16] = regs_eth_cfg.type_cw;
      end
      ETH_MAX_DATA: eth_rdata[FRAME_LEN_W-1:0] = regs_eth_cfg.max_data_field;
      default: eth_rdata = '0;
    endcase
  end

  always_comb begin
    port_rdata = '0;
    case (port_reg)
      PORT_CTRL: begin
        port_rdata[0]   = port_cur.enable;
        port_rdata[7:4] = port_cur.option;
      end
      PORT_UL_RING: begin
        port_rdata[PAGE_W-1:0]    = port_cur.ul_ring_base;
        port_rdata[16+:UL_RING_W] = port_cur.ul_ring_bfs;
      end
      PORT_TX_OFFSET: port_rdata[TX_OFFSET_W-1:0] = port_cur.tx_offset;
      default:        port_rdata = port_cur.subchannel2;
    endcase
  end

  always_comb begin
    cw_rdata = '0;
    case (port_reg)
      CW_NS_LOW:  cw_rdata[31:1] = cw_ns[port_index][31:1];
      CW_NS_HIGH: cw_rdata = cw_ns[port_index][CW_NS_COUNT-1:32];
      CW_CTRL: begin
        cw_rdata[CW_XS_COUNT-1:0] = cw_xs[port_index];
        cw_rdata[16+:SEQ_W]       = cw_seq_window[port_index];
      end
      default: cw_rdata = '0;
    endcase
  end

  always_comb begin
    ul_flow_rdata = '0;
    if (flow_reg == FLOW_FORMAT) begin
      ul_flow_rdata = format_pack(ul_cur_format);
    end else begin
      ul_flow_rdata[BUDGET_W-1:0] = ul_cur.budget;
    end
  end

  always_comb begin
    dl_flow_rdata = '0;
    case (flow_reg)
      FLOW_FORMAT: begin
        dl_flow_rdata     = format_pack(dl_cur_format);
        dl_flow_rdata[31] = dl_cur_busy;
      end
      FLOW_BUDGET_SLOT: dl_flow_rdata[MSG_BYTE_W-1:0] = dl_cur.slot_bytes;
      FLOW_MAP: begin
        dl_flow_rdata[MAP_W-1:0] = dl_cur.map_base;
        dl_flow_rdata[16+:MAP_W] = dl_cur.map_size;
      end
      default: dl_flow_rdata[SEQ_W-1:0] = dl_cur.seq_window;
    endcase
  end

  always_comb begin
    cfg_rdata = '0;
    if (eth_sel) begin
      cfg_rdata = eth_rdata;
    end else if (port_sel) begin
      cfg_rdata = port_rdata;
    end else if (cw_sel) begin
      cfg_rdata = cw_rdata;
    end else if (ul_flow_sel) begin
      cfg_rdata = ul_flow_rdata;
    end else if (dl_flow_sel) begin
      cfg_rdata = dl_flow_rdata;
    end
  end

endmodule
