rtl/common/vb_pkg.sv
rtl/common/vb_ram_sp.sv
rtl/common/vb_ram_1r1w.sv
rtl/regs/vb_regs_pkg.sv
rtl/regs/vb_regs_tables.sv
rtl/regs/vb_regs_snap.sv
rtl/regs/vb_regs.sv
dv/unit/regs_stat/tb_regs_stat.sv
