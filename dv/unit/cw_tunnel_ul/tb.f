rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_cw_tunnel_ul_reader.sv
rtl/hfh_cw_tunnel_ul.sv
rtl/assert/hfh_cw_tunnel_ul_assert.sv
dv/unit/cw_tunnel_ul/tb.sv
