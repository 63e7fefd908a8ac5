rtl/hfh_pkg.sv
rtl/hfh_ram_sp.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_cw_tunnel_dl.sv
rtl/assert/hfh_cw_tunnel_dl_assert.sv
dv/unit/cw_tunnel_dl/tb.sv
