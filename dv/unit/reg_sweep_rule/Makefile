# gv_reg_sweep_rule against the product rule
COCOTB_TOPLEVEL := gv_reg_sweep_rule
COCOTB_TEST_MODULES := test_reg_sweep_rule
RTL_SOURCES := gv_pkg.sv gv_reg_sweep_rule.sv
include ../../common.mk
