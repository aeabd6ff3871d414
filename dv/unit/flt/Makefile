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
RESULTS = $(BUILD_DIR)/results.xml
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

# a results file with no test case, or any failure or error, fails the target
check_results = $(PYTHON) -c 'import sys, xml.etree.ElementTree as T; \
cases = list(T.parse(sys.argv[1]).getroot().iter("testcase")); \
bad = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None or c.find("skipped") is not None]; \
[print("failed: " + n) for n in bad]; \
print("%d passed, %d failed" % (len(cases) - len(bad), len(bad))); \
sys.exit(1 if bad or not cases else 0)'

.PHONY: test build mutant-build mutant-run coverage-data clean

mutant-build mutant-run: RTL_COVERAGE = 0

build:
	@mkdir -p $(BUILD_DIR)
	@$(SUB) sim-build

test: build
	@rm -f $(RESULTS) $(BUILD_DIR)/coverage.dat
	@cd $(BUILD_DIR) && $(SUB) COCOTB_RESULTS_FILE=$(RESULTS) > $(BUILD_DIR)/test.log 2>&1 || true
	@grep -E '^\s*[0-9.]+ns (INFO|WARNING|ERROR).*(PASS|FAIL|RATE|COVER)' $(BUILD_DIR)/test.log || true
	@test -f $(RESULTS) || { echo "no results file, see $(BUILD_DIR)/test.log"; exit 1; }
	@$(check_results) $(RESULTS)

mutant-build: build

mutant-run:
	@rm -f $(RESULTS)
	@cd $(BUILD_DIR) && $(SUB) COCOTB_RESULTS_FILE=$(RESULTS) COCOTB_TEST_FILTER="$(MUTANT_TEST)$$" > $(BUILD_DIR)/mutant.log 2>&1 || true
	@test -f $(RESULTS) || { echo "no results file, see $(BUILD_DIR)/mutant.log"; exit 1; }
	@$(check_results) $(RESULTS)

# coverage of the last test run, running the tests when it has no data
coverage-data:
	@$(if $(wildcard $(BUILD_DIR)/coverage.dat),true,$(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile \
		BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) SVA_DIR=$(SVA_DIR) MODEL_DIR=$(MODEL_DIR) test || true)
	@printf '%s\n' $(BUILD_DIR)/coverage.dat > $(BUILD_DIR)/coverage_files.txt

clean:
	rm -rf $(BUILD_DIR)

endif
