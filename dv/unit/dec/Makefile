UNIT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD_DIR ?= $(abspath $(UNIT_DIR)/../../../build/unit_dec)
RTL_DIR ?= $(abspath $(UNIT_DIR)/../../../rtl)
SVA_DIR ?= $(abspath $(UNIT_DIR)/../../sva)
MODEL_DIR ?= $(abspath $(UNIT_DIR)/../../model)
PYTHON ?= python3

# line, branch and cover-property counts, written by every test run
RTL_COVERAGE ?= 1
ifeq ($(RTL_COVERAGE),1)
  SIM_DIR = $(BUILD_DIR)/sim
else
  SIM_DIR = $(BUILD_DIR)/sim_plain
endif
RESULTS = $(BUILD_DIR)/results.xml

ifeq ($(DEC_SIM),1)

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = hw_dec
COCOTB_TEST_MODULES = test_dec
SIM_BUILD = $(SIM_DIR)
VERILOG_SOURCES = $(wildcard $(RTL_DIR)/lib/*.v) $(addprefix $(RTL_DIR)/dec/,$(shell cat $(RTL_DIR)/dec/hw_dec.f))
VERILOG_SOURCES += $(SVA_DIR)/hw_dec_sva.sv $(SVA_DIR)/hw_skid_sva.sv $(SVA_DIR)/hw_fifo_sva.sv $(SVA_DIR)/hw_reset_sva.sv
CUSTOM_COMPILE_DEPS = $(shell find $(RTL_DIR)/dec $(RTL_DIR)/lib $(RTL_DIR)/include -type f) $(SVA_DIR)/hw_dec_sva.sv \
  $(SVA_DIR)/hw_skid_sva.sv $(SVA_DIR)/hw_fifo_sva.sv $(SVA_DIR)/hw_reset_sva.sv
COMPILE_ARGS += -I$(RTL_DIR)/include
# lint runs separately with -Wall, so warnings must not stop a simulation build
COMPILE_ARGS += --assert --x-initial unique --x-assign unique -Wno-fatal
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user
endif
# the slow files hold only construction and coverage tables, which take minutes at -O1
BUILD_ARGS += OPT_FAST=-O2 OPT_SLOW=-O0
# the run encoder of the hw_hdr testbench also builds the patch lists here
export PYTHONPATH := $(UNIT_DIR):$(MODEL_DIR):$(abspath $(UNIT_DIR)/../hdr):$(PYTHONPATH)
export PYTHONDONTWRITEBYTECODE = 1

include $(shell cocotb-config --makefiles)/Makefile.sim

sim-build: $(SIM_BUILD)/Vtop

else

SUB = $(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile DEC_SIM=1 BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) SVA_DIR=$(SVA_DIR) \
  RTL_COVERAGE=$(RTL_COVERAGE)

# a results file with no test case, or any failure or error not listed in known_issues.txt,
# fails the target
check_results = $(PYTHON) -c 'import sys, xml.etree.ElementTree as T; \
known = {l.split()[0] for l in open(sys.argv[2]) if l.strip() and not l.startswith("\#")}; \
cases = list(T.parse(sys.argv[1]).getroot().iter("testcase")); \
name = lambda c: c.get("classname") + "." + c.get("name"); \
bad = [name(c) for c in cases if c.find("failure") is not None or c.find("error") is not None or c.find("skipped") is not None]; \
new = [n for n in bad if n not in known]; \
[print(("known issue, still failing: " if n in known else "failed: ") + n) for n in bad]; \
[print("known issue no longer fails: " + name(c)) for c in cases if name(c) in known and name(c) not in bad]; \
print("%d passed, %d failed, %d known issues" % (len(cases) - len(bad), len(new), len(bad) - len(new))); \
sys.exit(1 if new or not cases else 0)'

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
	@$(check_results) $(RESULTS) $(UNIT_DIR)/known_issues.txt

mutant-build: build

mutant-run:
	@rm -f $(RESULTS)
	@cd $(BUILD_DIR) && $(SUB) COCOTB_RESULTS_FILE=$(RESULTS) COCOTB_TEST_FILTER="$(MUTANT_TEST)$$" > $(BUILD_DIR)/mutant.log 2>&1 || true
	@test -f $(RESULTS) || { echo "no results file, see $(BUILD_DIR)/mutant.log"; exit 1; }
	@$(check_results) $(RESULTS) $(UNIT_DIR)/known_issues.txt

# coverage of the last test run, running the tests when it has no data
coverage-data:
	@$(if $(wildcard $(BUILD_DIR)/coverage.dat),true,$(MAKE) --no-print-directory -f $(UNIT_DIR)/Makefile \
		BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) SVA_DIR=$(SVA_DIR) test || true)
	@printf '%s\n' $(BUILD_DIR)/coverage.dat > $(BUILD_DIR)/coverage_files.txt

clean:
	rm -rf $(BUILD_DIR)

endif
