# gv_ram_1r1w as flops, and over every register-file shape at once
ifeq ($(VARIANT),)
all:
	$(MAKE) VARIANT=flop
	$(MAKE) VARIANT=shapes
else
RTL_SOURCES := gv_pkg.sv gv_ram_1r1w.sv
ifeq ($(VARIANT),flop)
  COCOTB_TOPLEVEL := gv_ram_1r1w
  COCOTB_TEST_MODULES := test_gv_ram_1r1w
  PARAMS := WIDTH=24 DEPTH=100
else
  COCOTB_TOPLEVEL := tb_ram_1r1w_shapes
  COCOTB_TEST_MODULES := test_ram_1r1w_shapes
  TB_SOURCES := $(CURDIR)/tb_ram_1r1w_shapes.sv
  GV_MACROS := 1
endif
include ../../common.mk
endif
