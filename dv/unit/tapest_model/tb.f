+incdir+dv/model
rtl/common/vb_pkg.sv
dv/unit/tapest_model/tb_tapest_model.sv
