-f rtl/vb_top.f
+incdir+dv/env
+incdir+dv/model
+incdir+dv/top/tests
dv/model/vb_model_pkg.sv
dv/env/vb_top_if.sv
dv/env/vb_env_pkg.sv
dv/env/vb_tb_pkg.sv
dv/top/vb_alias_watch.sv
dv/top/vb_restart_check.sv
dv/top/tests/vb_top_test_pkg.sv
dv/top/vb_probes.sv
dv/top/vb_cover.sv
dv/top/tb_top.sv
