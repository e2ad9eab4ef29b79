# Receive events behind an older doorbell or completion of their QP held in a lane T skid
COCOTB_TOPLEVEL := tb_cache
COCOTB_TEST_MODULES := test_behind_skid
GV_BUILD := small
RTL_FILELIST := $(abspath ../cache/cache.f)
TB_SOURCES := $(abspath ../cache/tb_cache.sv)
COMPILE_ARGS += -GBUILD=0
PYTHONPATH := $(abspath ../cache):$(abspath ../cache_latency)
include ../../common.mk
