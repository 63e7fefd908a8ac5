rtl/hfh_pkg.sv
rtl/hfh_cpri_rx_framer.sv
rtl/assert/hfh_cpri_rx_framer_assert.sv
dv/unit/cpri_rx_framer/tb.sv
