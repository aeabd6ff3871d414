UNIT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(UNIT_DIR)/../../..)
BUILD_DIR ?= $(abspath $(UNIT_DIR)/../../../build/unit_inf)
RTL_DIR ?= $(REPO_DIR)/rtl
SVA_DIR ?= $(REPO_DIR)/dv/sva
PYTHON ?= python3
SEED ?= 1

# line, branch and cover-property counts, written by every test run
RTL_COVERAGE ?= 1
ifeq ($(RTL_COVERAGE),1)
  SIM_DIR = $(BUILD_DIR)/sim
else
  SIM_DIR = $(BUILD_DIR)/sim_plain
endif
RUN_DIR = $(BUILD_DIR)/run
# under a make -j that already runs, the compile and the groups take their slots from its jobserver
in_jobserver = $(findstring --jobserver-auth,$(MAKEFLAGS))
GROUPS = stream engine fuzz error kill

ifeq ($(INF_SIM),1)

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = hw_inf
COCOTB_TEST_MODULES ?= test_inf
SIM_BUILD = $(SIM_DIR)

# one module per file, so every file of the unit and the library is read
VERILOG_SOURCES = $(wildcard $(RTL_DIR)/lib/*.v) $(wildcard $(RTL_DIR)/inf/*.v)
VERILOG_SOURCES += $(wildcard $(SVA_DIR)/hw_inf_sva.sv $(SVA_DIR)/hw_skid_sva.sv $(SVA_DIR)/hw_fifo_sva.sv $(SVA_DIR)/hw_reset_sva.sv)
VERILOG_SOURCES += $(SVA_DIR)/hw_error_cover.sv $(SVA_DIR)/hw_inf_cover.sv
CUSTOM_COMPILE_DEPS = $(shell find $(RTL_DIR)/inf $(RTL_DIR)/lib $(RTL_DIR)/include -type f)
COMPILE_ARGS += -I$(RTL_DIR)/include -I$(RTL_DIR)/inf
# lint runs separately with -Wall, so warnings must not stop a simulation build
COMPILE_ARGS += --assert --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user
endif
# the slow files hold only construction and coverage tables, which take minutes at -O1
BUILD_ARGS += OPT_FAST=-O2 OPT_SLOW=-O0 $(if $(in_jobserver),,-j$(shell nproc))
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)

export PYTHONPATH := $(UNIT_DIR):$(REPO_DIR)/dv/model:$(PYTHONPATH)
export PYTHONDONTWRITEBYTECODE = 1
export INF_SEED = $(SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim

sim-build: $(SIM_BUILD)/Vtop

else

SUB = $(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile INF_SIM=1 BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) \
	SVA_DIR=$(SVA_DIR) SEED=$(SEED) RTL_COVERAGE=$(RTL_COVERAGE)

# runs use the model made by the build target as it is, because parallel runs that each
# rebuilt it after a source change would write into one folder at once
RUN = $(SUB) -o $(SIM_DIR)/Vtop -o $(SIM_DIR)/Vtop.mk
SUMMARY = $(PYTHON) $(UNIT_DIR)/summary.py

.PHONY: test rate build mutant-build mutant-run coverage-data clean

rate mutant-build mutant-run: RTL_COVERAGE = 0

build:
	@mkdir -p $(BUILD_DIR)
	@$(SUB) sim-build > $(BUILD_DIR)/build.log 2>&1 || { tail -n 40 $(BUILD_DIR)/build.log; exit 1; }

# the groups run as separate simulations in parallel, each in its own folder
test: build
	@rm -rf $(RUN_DIR)
	@$(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile $(if $(in_jobserver),,-j$(words $(GROUPS))) \
		BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) SVA_DIR=$(SVA_DIR) SEED=$(SEED) RTL_COVERAGE=$(RTL_COVERAGE) \
		$(addprefix group-,$(GROUPS))
	@$(SUMMARY) $(UNIT_DIR)/test_inf.py $(RUN_DIR) $(GROUPS)

group-%:
	@mkdir -p $(RUN_DIR)/$*
	@cd $(RUN_DIR)/$* && $(RUN) COCOTB_RESULTS_FILE=$(RUN_DIR)/$*/results.xml \
		COCOTB_TEST_FILTER=test_inf.test_$*_ > $(RUN_DIR)/$*/test.log 2>&1 || true
	@grep -hoE '(PASS|COVER) [a-z ]+: .*' $(RUN_DIR)/$*/test.log || true

rate: build
	@rm -rf $(RUN_DIR)/rate
	@mkdir -p $(RUN_DIR)/rate
	@cd $(RUN_DIR)/rate && $(RUN) COCOTB_TEST_MODULES=rate_inf COCOTB_RESULTS_FILE=$(RUN_DIR)/rate/results.xml \
		> $(RUN_DIR)/rate/test.log 2>&1 || true
	@grep -hoE 'RATE .*' $(RUN_DIR)/rate/test.log || true
	@$(SUMMARY) $(UNIT_DIR)/rate_inf.py $(RUN_DIR) rate

mutant-build: build

mutant-run:
	@rm -rf $(RUN_DIR)/mutant
	@mkdir -p $(RUN_DIR)/mutant
	@cd $(RUN_DIR)/mutant && $(RUN) COCOTB_RESULTS_FILE=$(RUN_DIR)/mutant/results.xml \
		COCOTB_TEST_FILTER="test_inf.$(MUTANT_TEST)$$" > $(RUN_DIR)/mutant/test.log 2>&1 || true
	@$(SUMMARY) --only $(MUTANT_TEST) $(UNIT_DIR)/test_inf.py $(RUN_DIR) mutant

# coverage of the last test run, running the tests when a group has no data
coverage-data:
	@$(if $(strip $(foreach g,$(GROUPS),$(if $(wildcard $(RUN_DIR)/$(g)/coverage.dat),,$(g)))),$(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile \
		BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) SVA_DIR=$(SVA_DIR) SEED=$(SEED) test || true,true)
	@printf '%s\n' $(foreach g,$(GROUPS),$(RUN_DIR)/$(g)/coverage.dat) > $(BUILD_DIR)/coverage_files.txt

clean:
	rm -rf $(BUILD_DIR)

endif
