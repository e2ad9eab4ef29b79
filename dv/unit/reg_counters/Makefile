# gv_reg_counters against a count of every strobe
COCOTB_TOPLEVEL := gv_reg_counters
COCOTB_TEST_MODULES := test_reg_counters
RTL_SOURCES := gv_pkg.sv gv_ram_1r1w.sv gv_reg_counters.sv
include ../../common.mk
