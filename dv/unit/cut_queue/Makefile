# Cut queue of lane F against a model of its window, backlog and follower rules
COCOTB_TOPLEVEL := gv_cut_queue
COCOTB_TEST_MODULES := test_cut_queue
PARAMS := CUT_DEPTH=16 LOOKAHEAD=4
RTL_SOURCES := gv_pkg.sv gv_cache_pkg.sv gv_cut_queue.sv
include ../../common.mk
