# gv_timebase against the cycle-count formula
COCOTB_TOPLEVEL := gv_timebase
COCOTB_TEST_MODULES := test_gv_timebase
RTL_SOURCES := gv_pkg.sv gv_timebase.sv
include ../../common.mk
