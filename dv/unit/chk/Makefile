UNIT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(UNIT_DIR)/../../..)
BUILD_DIR ?= $(REPO_DIR)/build/unit_chk
RTL_DIR ?= $(REPO_DIR)/rtl
SVA_DIR ?= $(REPO_DIR)/dv/sva
PYTHON ?= python3
SEED ?= 1

# line, branch and cover-property counts, written by every test run
RTL_COVERAGE ?= 1
SIM_DIR = $(BUILD_DIR)/$(if $(filter 1,$(RTL_COVERAGE)),sim,sim_plain)
RESULTS = $(BUILD_DIR)/results.xml
CHECKERS = $(addprefix $(SVA_DIR)/,hw_chk_sva.sv hw_fifo_sva.sv hw_reset_sva.sv)

ifeq ($(CHK_SIM),1)

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = hw_chk
COCOTB_TEST_MODULES = test_chk
SIM_BUILD = $(SIM_DIR)
VERILOG_SOURCES = $(wildcard $(RTL_DIR)/lib/*.v) $(addprefix $(RTL_DIR)/chk/,$(shell cat $(RTL_DIR)/chk/hw_chk.f)) $(CHECKERS)
CUSTOM_COMPILE_DEPS = $(shell find $(RTL_DIR)/chk $(RTL_DIR)/lib $(RTL_DIR)/include -type f) $(CHECKERS)
COMPILE_ARGS += -I$(RTL_DIR)/include
# lint runs separately with -Wall, so warnings must not stop a simulation build
COMPILE_ARGS += --assert --x-initial unique --x-assign unique -Wno-fatal
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user
endif
BUILD_ARGS += OPT_FAST=-O2 OPT_SLOW=-O0
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)

export PYTHONPATH := $(UNIT_DIR):$(REPO_DIR)/dv/model:$(PYTHONPATH)
export PYTHONDONTWRITEBYTECODE = 1
export CHK_SEED = $(SEED)

include $(shell cocotb-config --makefiles)/Makefile.sim

sim-build: $(SIM_BUILD)/Vtop

else

SUB = $(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile CHK_SIM=1 BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) \
	SVA_DIR=$(SVA_DIR) SEED=$(SEED) RTL_COVERAGE=$(RTL_COVERAGE)

.PHONY: test build mutant-build mutant-run coverage-data clean

mutant-build mutant-run: RTL_COVERAGE = 0

build:
	@mkdir -p $(BUILD_DIR)
	@$(SUB) sim-build > $(BUILD_DIR)/build.log 2>&1 || { tail -n 40 $(BUILD_DIR)/build.log; exit 1; }

# a test listed in known_issues.txt is reported but does not fail the target, as in dv/tb
test: build
	@rm -f $(RESULTS) $(BUILD_DIR)/coverage.dat
	@cd $(BUILD_DIR) && $(SUB) COCOTB_RESULTS_FILE=$(RESULTS) > $(BUILD_DIR)/test.log 2>&1 || true
	@grep -hoE '(PASS|COVER|RATE) [a-z0-9_ ]+: .*' $(BUILD_DIR)/test.log || true
	@$(PYTHON) $(UNIT_DIR)/results.py $(RESULTS) $(UNIT_DIR)/known_issues.txt

mutant-build: build

mutant-run:
	@rm -f $(RESULTS)
	@cd $(BUILD_DIR) && $(SUB) COCOTB_RESULTS_FILE=$(RESULTS) COCOTB_TEST_FILTER="$(MUTANT_TEST)$$" > $(BUILD_DIR)/mutant.log 2>&1 || true
	@$(PYTHON) $(UNIT_DIR)/results.py $(RESULTS)

# coverage of the last test run, running the tests when it has no data
coverage-data:
	@$(if $(wildcard $(BUILD_DIR)/coverage.dat),true,$(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile \
		BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) SVA_DIR=$(SVA_DIR) SEED=$(SEED) test || true)
	@printf '%s\n' $(BUILD_DIR)/coverage.dat > $(BUILD_DIR)/coverage_files.txt

clean:
	rm -rf $(BUILD_DIR)

endif
