rtl/hfh_pkg.sv
rtl/hfh_bfp_compress_lane.sv
rtl/hfh_bfp_compress.sv
rtl/assert/hfh_bfp_assert.sv
dv/unit/bfp/tb.sv
