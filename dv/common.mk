# Shared cocotb and Verilator settings, included by every test folder Makefile.
#
# A test folder sets COCOTB_TOPLEVEL and COCOTB_TEST_MODULES, optionally
# RTL_SOURCES (file names under rtl/, for a unit test that should not compile
# the whole build), TB_SOURCES (testbench HDL), PARAMS (NAME=value list for
# the toplevel), GV_BUILD (large or small), GV_BUILD_PARAM = 1 when the
# toplevel takes the BUILD parameter, GV_MACROS = 1 for the ASAP7 macro
# models, and VARIANT for folders that build several configurations. Then it
# includes this file. Every test module listed in COCOTB_TEST_MODULES runs on
# the folder's one compiled model, and folders may run in parallel.

DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(DV_DIR)/..)
RTL_DIR ?= $(REPO_DIR)/rtl
GV_BUILD_DIR ?= $(REPO_DIR)/build

TEST_ID ?= $(patsubst $(DV_DIR)/%,%,$(CURDIR))
GV_BUILD ?= large
GV_MACROS ?= 0
SEED ?= 1
PARAMS ?=

# Sources and build selection from the file lists
RTL_FILELIST ?= $(RTL_DIR)/gv_$(GV_BUILD).f
gv_f_lines = $(shell sed -e 's://.*$$::' $(1))
gv_f_sources = $(addprefix $(dir $(1)),$(filter-out -%,$(call gv_f_lines,$(1))))
gv_f_options = $(filter -%,$(call gv_f_lines,$(1)))

ifdef RTL_SOURCES
  VERILOG_SOURCES += $(addprefix $(RTL_DIR)/,$(RTL_SOURCES))
else
  VERILOG_SOURCES += $(call gv_f_sources,$(RTL_FILELIST))
endif
ifeq ($(GV_MACROS),1)
  VERILOG_SOURCES += $(call gv_f_sources,$(RTL_DIR)/gv_macros.f)
  COMPILE_ARGS += -DGV_ASAP7_MACROS
endif
VERILOG_SOURCES += $(TB_SOURCES)
ifeq ($(GV_BUILD_PARAM),1)
  COMPILE_ARGS += $(call gv_f_options,$(RTL_FILELIST))
endif
COMPILE_ARGS += $(addprefix -G,$(PARAMS))

# One compiled model per folder and variant. The argument file forces a
# rebuild when the options change.
MODEL_NAME := $(subst /,_,$(TEST_ID))$(if $(VARIANT),_$(VARIANT))
SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(GV_BUILD_DIR)/sim/$(MODEL_NAME)
COCOTB_RESULTS_FILE := $(GV_BUILD_DIR)/results/$(subst /,_,$(TEST_ID))$(if $(VARIANT),_$(VARIANT)).xml
export COCOTB_RANDOM_SEED ?= $(SEED)
export PYTHONDONTWRITEBYTECODE := 1
export PYTHONPATH := $(DV_DIR):$(CURDIR)$(if $(PYTHONPATH),:$(PYTHONPATH))

# Assertions on, random initial state, light C++ optimisation for short builds
COMPILE_ARGS += --assert -Wno-fatal --x-assign unique --x-initial unique
GV_OPT ?= -O1
GV_JOBS ?= $(shell nproc)
COMPILE_ARGS += -CFLAGS $(GV_OPT) $(RTL_DIR)/lint/verilator.vlt
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
BUILD_ARGS += -j $(GV_JOBS)

# Only the toplevel's own signals are public to the testbench, except in folders whose tests read
# inside the design. cocotb makes every signal public by default, which keeps Verilator from
# optimizing the model, so a top-level test then takes about twice the CPU time.
GV_PUBLIC_ALL := unit/cache unit/cache_latency unit/gv_fifo unit/gv_ram_1r1w unit/gv_ram_1rw
GV_PUBLIC ?= $(if $(filter $(TEST_ID),$(GV_PUBLIC_ALL)),all,top)
ifeq ($(GV_PUBLIC),top)
  GV_PUBLIC_VLT := $(GV_BUILD_DIR)/sim/public_$(COCOTB_TOPLEVEL).vlt
  COMPILE_ARGS += $(GV_PUBLIC_VLT)
endif

GV_ARGS_FILE := $(SIM_BUILD)/compile_args.txt
GV_ARGS_TEXT := $(COCOTB_TOPLEVEL) $(COMPILE_ARGS) $(VERILOG_SOURCES)
$(shell mkdir -p $(SIM_BUILD) $(dir $(COCOTB_RESULTS_FILE)) && \
  (echo '$(GV_ARGS_TEXT)' | cmp -s - $(GV_ARGS_FILE) || echo '$(GV_ARGS_TEXT)' > $(GV_ARGS_FILE)))
CUSTOM_COMPILE_DEPS += $(GV_ARGS_FILE) $(RTL_FILELIST)
ifeq ($(GV_PUBLIC),top)
  $(shell tmp=$(GV_PUBLIC_VLT).$$$$ && echo '`verilator_config' > $$tmp && \
    echo 'public_flat_rw -module "$(COCOTB_TOPLEVEL)" -var "*"' >> $$tmp && \
    { cmp -s $$tmp $(GV_PUBLIC_VLT) && rm $$tmp || mv $$tmp $(GV_PUBLIC_VLT); })
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

ifeq ($(GV_PUBLIC),top)
  COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS))
endif

# A test filter that matches nothing leaves a results file without test cases, which cocotb
# passes. We fail it, so a renamed test cannot drop out of a folder's run.
define check_results
	@$(PYTHON_BIN) -m cocotb_tools.check_results $(COCOTB_RESULTS_FILE)
	@grep -q '<testcase' $(COCOTB_RESULTS_FILE) || { echo "no test ran, see COCOTB_TEST_FILTER" >&2; exit 1; }
endef

# Compile only, where the model is, and the key by which dv/run_tests.py lets folders that
# build the same configuration share one model
.PHONY: model model-dir model-info
model: $(SIM_BUILD)/Vtop

model-dir:
	@echo $(SIM_BUILD)

model-info:
	@echo "key $$(echo '$(GV_ARGS_TEXT)' | md5sum | cut -c1-16)"
	@echo "dir $(SIM_BUILD)"
