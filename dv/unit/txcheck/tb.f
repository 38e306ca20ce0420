+incdir+dv/env
rtl/common/vb_pkg.sv
dv/env/vb_tb_pkg.sv
dv/unit/txcheck/tb_txcheck.sv
