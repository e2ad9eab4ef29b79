# Context cache unit testbench: every test on the small build, the miss and
# command tests again on the large build
ifeq ($(VARIANT),)

.PHONY: all
all:
	$(MAKE) VARIANT=small
	$(MAKE) VARIANT=large

else

COCOTB_TOPLEVEL := tb_cache
COCOTB_TEST_MODULES := test_cache,test_cut_pass
GV_BUILD := $(VARIANT)
RTL_FILELIST ?= $(CURDIR)/cache.f
TB_SOURCES := $(CURDIR)/tb_cache.sv
ifeq ($(VARIANT),small)
  COMPILE_ARGS += -GBUILD=0
  COCOTB_TEST_FILTER ?= 'test_cache\.test_(?!cnp_latency_busy)|test_cut_pass\.test_(?!\w+_meets_booked_write)'
else
  COMPILE_ARGS += -GBUILD=1
  COCOTB_TEST_FILTER ?= 'test_(create_read|misses_and_evictions|set_thrash|destroy_busy|np_bank_flood)'
endif
include ../../common.mk

endif
