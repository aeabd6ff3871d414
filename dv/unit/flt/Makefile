UNIT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(UNIT_DIR)/../../..)
BUILD_DIR ?= $(REPO_DIR)/build/unit_flt
RTL_DIR ?= $(REPO_DIR)/rtl
SVA_DIR ?= $(REPO_DIR)/dv/sva
MODEL_DIR ?= $(REPO_DIR)/dv/model
PYTHON ?= python3

# line, branch and cover-property counts, written by every test run
RTL_COVERAGE ?= 1
ifeq ($(RTL_COVERAGE),1)
  SIM_DIR = $(BUILD_DIR)/sim
else
  SIM_DIR = $(BUILD_DIR)/sim_plain
endif
RUN_DIR = $(BUILD_DIR)/run
JOBS ?= $(shell nproc)
# under a make -j that already runs, the runs take their slots from its jobserver
PARALLEL = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
# hw_orc_cover.sv holds the partial-beat covers of hw_flt; its binds to other units find no instance here
FLT_CHECKERS = $(addprefix $(SVA_DIR)/,hw_flt_sva.sv hw_flt_bmi_sva.sv hw_flt_compact_sva.sv hw_flt_slice_sva.sv \
  hw_skid_sva.sv hw_fifo_sva.sv hw_reset_sva.sv hw_orc_cover.sv)

ifeq ($(FLT_SIM),1)

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = hw_flt
COCOTB_TEST_MODULES = test_flt
SIM_BUILD = $(SIM_DIR)
VERILOG_SOURCES = $(wildcard $(RTL_DIR)/lib/*.v) $(addprefix $(RTL_DIR)/flt/,$(shell cat $(RTL_DIR)/flt/hw_flt.f))
VERILOG_SOURCES += $(FLT_CHECKERS)
CUSTOM_COMPILE_DEPS = $(shell find $(RTL_DIR)/flt $(RTL_DIR)/lib $(RTL_DIR)/include -type f) $(FLT_CHECKERS)
COMPILE_ARGS += -I$(RTL_DIR)/include -GFLT_ENABLE=1
# lint runs separately with -Wall, so warnings must not stop a simulation build
COMPILE_ARGS += --assert --x-initial unique --x-assign unique -Wno-fatal
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user
endif
# the slow files hold only construction and coverage tables, which take minutes at -O1
BUILD_ARGS += OPT_FAST=-O2 OPT_SLOW=-O0
export PYTHONPATH := $(UNIT_DIR):$(MODEL_DIR):$(PYTHONPATH)
export PYTHONDONTWRITEBYTECODE = 1

include $(shell cocotb-config --makefiles)/Makefile.sim

sim-build: $(SIM_BUILD)/Vtop

else

SUB = $(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile FLT_SIM=1 BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) SVA_DIR=$(SVA_DIR) \
  MODEL_DIR=$(MODEL_DIR) RTL_COVERAGE=$(RTL_COVERAGE)
# runs use the model made by the build target as it is, because parallel runs that each
# rebuilt it after a source change would write into one folder at once
RUN = $(SUB) -o $(SIM_DIR)/Vtop -o $(SIM_DIR)/Vtop.mk
SUMMARY = $(PYTHON) $(UNIT_DIR)/summary.py
TESTS := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' $(UNIT_DIR)/test_flt.py)
SUB_VARS = BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) SVA_DIR=$(SVA_DIR) MODEL_DIR=$(MODEL_DIR) RTL_COVERAGE=$(RTL_COVERAGE)

.PHONY: test build mutant-build mutant-run coverage-data clean

mutant-build mutant-run: RTL_COVERAGE = 0

build:
	@mkdir -p $(BUILD_DIR)
	@$(SUB) sim-build > $(BUILD_DIR)/build.log 2>&1 || { tail -n 40 $(BUILD_DIR)/build.log; exit 1; }

# every test is its own simulation, so that an assertion that stops one leaves the others running
test: build
	@rm -rf $(RUN_DIR)
	@$(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile $(PARALLEL) $(SUB_VARS) $(addprefix run-,$(TESTS))
	@$(SUMMARY) $(RUN_DIR) $(TESTS)

run-%:
	@mkdir -p $(RUN_DIR)/$*
	@cd $(RUN_DIR)/$* && $(RUN) COCOTB_RESULTS_FILE=$(RUN_DIR)/$*/results.xml COCOTB_TEST_FILTER='test_flt.$*$$' \
	  > $(RUN_DIR)/$*/test.log 2>&1 || true

mutant-build: build

# a planted fault is caught by any failure, a listed known issue included
mutant-run:
	@rm -rf $(BUILD_DIR)/mutant/$(MUTANT_TEST)
	@$(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile $(SUB_VARS) RUN_DIR=$(BUILD_DIR)/mutant run-$(MUTANT_TEST)
	@$(SUMMARY) --strict $(BUILD_DIR)/mutant $(MUTANT_TEST)

# coverage of the last test run, running the tests when one of them has no data
coverage-data:
	@$(if $(strip $(foreach t,$(TESTS),$(if $(wildcard $(RUN_DIR)/$(t)/coverage.dat),,$(t)))), \
	  $(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile $(SUB_VARS) test || true,true)
	@printf '%s\n' $(foreach t,$(TESTS),$(RUN_DIR)/$(t)/coverage.dat) > $(BUILD_DIR)/coverage_files.txt

clean:
	rm -rf $(BUILD_DIR)

endif
