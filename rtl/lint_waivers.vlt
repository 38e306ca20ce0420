`verilator_config
// The shared package serves every unit, so each build leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/vb_pkg.sv"
