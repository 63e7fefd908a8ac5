rtl/hfh_pkg.sv
dv/env/hfh_flow_cfg_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_ul_packetizer_realign.sv
rtl/hfh_ul_packetizer.sv
rtl/assert/hfh_ul_packetizer_assert.sv
dv/unit/ul_packetizer/tb.sv
