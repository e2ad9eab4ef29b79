# Reaction-point unit testbench (cocotb on Verilator) and exhaustive checks
RTL_DIR ?= $(abspath ../../../rtl)
TOP ?= gv_rp_cut

SIM ?= verilator
TOPLEVEL_LANG = verilog
VERILOG_SOURCES = $(RTL_DIR)/gv_pkg.sv \
                  $(RTL_DIR)/gv_arith_pkg.sv \
                  $(RTL_DIR)/gv_ram_1r1w.sv \
                  $(RTL_DIR)/gv_ram_1rw.sv \
                  $(RTL_DIR)/gv_timer_recip.sv \
                  $(RTL_DIR)/gv_catchup.sv \
                  $(RTL_DIR)/gv_alpha_decay.sv \
                  $(RTL_DIR)/gv_cut_link.sv \
                  $(RTL_DIR)/gv_rp_cut.sv \
                  $(RTL_DIR)/gv_byte_step.sv
COCOTB_TOPLEVEL = $(TOP)
COCOTB_TEST_MODULES = test_$(patsubst gv_%,%,$(TOP))
COMPILE_ARGS += --assert -Wno-fatal
ifeq ($(TOP),gv_catchup)
COMPILE_ARGS += -GTAG_W=37
endif
ifeq ($(TOP),gv_rp_cut)
COMPILE_ARGS += -GTAG_W=9
endif
BUILD_DIR ?= $(if $(GV_BUILD_DIR),$(GV_BUILD_DIR)/unit_rp,sim_build)
SIM_BUILD = $(BUILD_DIR)/$(TOP)
COCOTB_RESULTS_FILE = $(BUILD_DIR)/$(TOP)/results.xml

include $(shell cocotb-config --makefiles)/Makefile.sim

VERILATOR ?= verilator

.PHONY: regress recip_check alpha_exhaustive

# Every unit test, the reciprocal proof and the exhaustive alpha check. This is
# the folder's default goal, so the test runner runs all of them.
.DEFAULT_GOAL := regress

regress: recip_check alpha_exhaustive
	$(MAKE) TOP=gv_timer_recip BUILD_DIR=$(BUILD_DIR) sim
	$(MAKE) TOP=gv_catchup BUILD_DIR=$(BUILD_DIR) sim
	$(MAKE) TOP=gv_rp_cut BUILD_DIR=$(BUILD_DIR) sim
	$(MAKE) TOP=gv_byte_step BUILD_DIR=$(BUILD_DIR) sim

recip_check: $(BUILD_DIR)/recip_check
	$(BUILD_DIR)/recip_check

$(BUILD_DIR)/recip_check: recip_check.c
	mkdir -p $(BUILD_DIR)
	$(CC) -O2 -o $@ $<

alpha_exhaustive:
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 4 -O3 --top-module tb_alpha_exhaustive \
	  --Mdir $(BUILD_DIR)/alpha_exhaustive $(RTL_DIR)/gv_pkg.sv $(RTL_DIR)/gv_ram_1r1w.sv \
	  $(RTL_DIR)/gv_ram_1rw.sv $(RTL_DIR)/gv_alpha_decay.sv tb_alpha_exhaustive.sv
	$(BUILD_DIR)/alpha_exhaustive/Vtb_alpha_exhaustive
