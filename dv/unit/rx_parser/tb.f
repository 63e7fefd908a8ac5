rtl/hfh_pkg.sv
dv/env/hfh_flow_cfg_pkg.sv
rtl/hfh_rx_parser_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_rx_parser_ingress.sv
rtl/hfh_rx_parser_frame.sv
rtl/hfh_rx_parser_walker.sv
rtl/hfh_rx_parser_check.sv
rtl/hfh_rx_parser_writer.sv
rtl/hfh_rx_parser_commit.sv
rtl/hfh_rx_parser.sv
rtl/assert/hfh_rx_parser_assert.sv
+incdir+dv/unit/rx_parser
dv/unit/rx_parser/tb.sv
