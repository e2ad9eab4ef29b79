# gv_tc_arb alone against a cycle model of its rules
COCOTB_TOPLEVEL := gv_tc_arb
COCOTB_TEST_MODULES := test_tc_arb
RTL_FILELIST := $(CURDIR)/tc_arb.f
include ../../common.mk
