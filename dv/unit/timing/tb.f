rtl/hfh_pkg.sv
rtl/hfh_timing.sv
rtl/assert/hfh_timing_assert.sv
dv/unit/timing/tb.sv
