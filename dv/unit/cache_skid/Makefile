# Receive events right behind an older doorbell or completion of their QP still queued behind dispatch
COCOTB_TOPLEVEL := tb_cache
COCOTB_TEST_MODULES := test_behind_dispatch
GV_BUILD := small
RTL_FILELIST := $(abspath ../cache/cache.f)
TB_SOURCES := $(abspath ../cache/tb_cache.sv)
COMPILE_ARGS += -GBUILD=0
PYTHONPATH := $(abspath ../cache):$(abspath ../cache_latency)
# The tests read the lanes' stages
GV_PUBLIC := all
include ../../common.mk
