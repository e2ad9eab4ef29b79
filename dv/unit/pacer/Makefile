# gv_pacer against exact rational arithmetic
COCOTB_TOPLEVEL := gv_pacer
COCOTB_TEST_MODULES := test_pacer
RTL_FILELIST := $(CURDIR)/pacer.f
PARAMS := TAG_W=16
include ../../common.mk
