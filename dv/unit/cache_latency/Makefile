# CNP-to-new-rate latency with the line busy in lane T, on the cache unit testbench
COCOTB_TOPLEVEL := tb_cache
COCOTB_TEST_MODULES := test_cache,test_cut_beside_completion
COCOTB_TEST_FILTER := 'test_cnp_latency_busy|test_cut_beside_completion'
GV_BUILD := small
RTL_FILELIST := $(abspath ../cache/cache.f)
TB_SOURCES := $(abspath ../cache/tb_cache.sv)
COMPILE_ARGS += -GBUILD=0
PYTHONPATH := $(abspath ../cache)
include ../../common.mk
