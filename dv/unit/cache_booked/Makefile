# Takes that meet a write already booked on their bank, on the cache unit testbench
COCOTB_TOPLEVEL := tb_cache
COCOTB_TEST_MODULES := test_cut_pass
COCOTB_TEST_FILTER := 'test_(completion|doorbell)_meets_booked_write'
GV_BUILD := small
GV_PUBLIC := all
RTL_FILELIST := $(abspath ../cache/cache.f)
TB_SOURCES := $(abspath ../cache/tb_cache.sv)
COMPILE_ARGS += -GBUILD=0
PYTHONPATH := $(abspath ../cache)
include ../../common.mk
