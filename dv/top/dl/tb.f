-f rtl/hfh_minimal.f
-f dv/env/hfh_env.f
+incdir+dv/tests
dv/top/dl/dl_tests_pkg.sv
dv/top/dl/tb.sv
