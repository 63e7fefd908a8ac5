-f rtl/hfh_minimal.f
rtl/assert/hfh_top_cover.sv
-f dv/env/hfh_env.f
+incdir+dv/tests
dv/top/dl/dl_tests_pkg.sv
dv/top/dl/tb.sv
