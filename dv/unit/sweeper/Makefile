# gv_sweeper visit order, spacing and the late flag
COCOTB_TOPLEVEL := gv_sweeper
COCOTB_TEST_MODULES := test_sweeper
RTL_FILELIST := $(CURDIR)/sweeper.f
include ../../common.mk
