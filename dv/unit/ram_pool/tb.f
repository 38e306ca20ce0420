rtl/common/vb_ram_sp.sv
rtl/common/vb_ram_pool.sv
dv/unit/ram_pool/pool_harness.sv
dv/unit/ram_pool/tb_ram_pool.sv
