-f rtl/hfh_minimal.f
-f dv/env/hfh_env.f
+incdir+dv/tests
dv/top/ul/ul_tests_pkg.sv
dv/top/ul/tb.sv
