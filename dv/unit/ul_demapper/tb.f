rtl/hfh_pkg.sv
dv/env/hfh_flow_cfg_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_ul_demapper_lane.sv
rtl/hfh_ul_demapper_appender.sv
rtl/hfh_ul_demapper.sv
rtl/assert/hfh_ul_demapper_assert.sv
dv/unit/ul_demapper/tb.sv
