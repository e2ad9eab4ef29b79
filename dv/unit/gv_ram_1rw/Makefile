# gv_ram_1rw as flops, and over every macro shape at once
ifeq ($(VARIANT),)
all:
	$(MAKE) VARIANT=flop
	$(MAKE) VARIANT=shapes
else
RTL_SOURCES := gv_pkg.sv gv_ram_1rw.sv
ifeq ($(VARIANT),flop)
  COCOTB_TOPLEVEL := gv_ram_1rw
  COCOTB_TEST_MODULES := test_gv_ram_1rw
  PARAMS := WIDTH=16 DEPTH=200
else
  COCOTB_TOPLEVEL := tb_ram_1rw_shapes
  COCOTB_TEST_MODULES := test_ram_1rw_shapes
  TB_SOURCES := $(CURDIR)/tb_ram_1rw_shapes.sv
  GV_MACROS := 1
endif
include ../../common.mk
endif
