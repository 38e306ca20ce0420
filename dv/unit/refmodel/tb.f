+incdir+dv/model
+incdir+dv/env
rtl/common/vb_pkg.sv
rtl/eq/vb_eq_tables_pkg.sv
dv/env/vb_tb_pkg.sv
dv/model/vb_model_pkg.sv
dv/unit/refmodel/tb_refmodel.sv
