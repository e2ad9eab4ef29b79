# gv_bank_sched alone against a cycle model of its precedence, clash and booking rules
COCOTB_TOPLEVEL := gv_bank_sched
COCOTB_TEST_MODULES := test_bank_sched
RTL_FILELIST := $(CURDIR)/bank_sched.f
include ../../common.mk
