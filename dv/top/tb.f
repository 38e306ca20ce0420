-f rtl/vb_top.f
+incdir+dv/env
+incdir+dv/top/tests
dv/env/vb_top_if.sv
dv/env/vb_env_pkg.sv
dv/env/vb_tb_pkg.sv
dv/top/tests/vb_top_test_pkg.sv
dv/top/tb_top.sv
