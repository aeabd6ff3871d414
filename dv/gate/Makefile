GATE_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT_DIR := $(abspath $(GATE_DIR)/../..)
BUILD_DIR ?= $(ROOT_DIR)/build/gate
GATE_NETLIST ?= $(ROOT_DIR)/build/synth/hw_orc/results/asap7/hw_orc/base/1_2_yosys.v
FLOW_HOME ?= /opt/orfs/flow
PYTHON ?= python3
override BUILD_DIR := $(abspath $(BUILD_DIR))
override GATE_NETLIST := $(abspath $(GATE_NETLIST))

CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(sort $(wildcard $(CELL_DIR)/*RVT*.v)) $(CELL_DIR)/empty.v
MACRO_MODELS = $(sort $(wildcard $(ROOT_DIR)/rtl/lib/macros/*.v))
NETLIST = $(BUILD_DIR)/netlist.v
SIM_DIR = $(BUILD_DIR)/sim
TESTS = test_gate.test_gate_reset test_gate.test_gate_jobs test_gate.test_gate_four_jobs \
  test_gate.test_gate_jobs_known_start

# known start: every flop and macro word starts at 0 or 1 from KNOWN_SEED
KNOWN_SEED ?= 1
KNOWN_DIR = $(BUILD_DIR)/known
KNOWN_NETLIST = $(KNOWN_DIR)/netlist.v
KNOWN_MACROS = $(addprefix $(KNOWN_DIR)/macros/,$(notdir $(MACRO_MODELS)))

# one unit from its own netlist (make -C syn unit TOP=<unit>) inside the RTL of the rest of hw_orc,
# from an all-x start; UNIT_DUMP=1 also dumps the unit's nets, and UNIT_KNOWN starts the unit's
# flops whose module/instance matches it at 0 or 1 from UNIT_SEED
UNIT ?= hw_flt
UNIT_NETLIST ?= $(ROOT_DIR)/build/synth/$(UNIT)/results/asap7/$(UNIT)/base/1_2_yosys.v
UNIT_DUMP ?= 0
UNIT_KNOWN ?=
UNIT_SEED ?= 1
override UNIT_NETLIST := $(abspath $(UNIT_NETLIST))
UNIT_NAME = $(UNIT)$(if $(UNIT_KNOWN),_known$(UNIT_SEED))
UNIT_DIR = $(BUILD_DIR)/unit/$(UNIT_NAME)
UNIT_LIST = $(wildcard $(ROOT_DIR)/rtl/*/$(UNIT).f)
UNIT_RTL = $(wildcard $(ROOT_DIR)/rtl/*/$(UNIT).v)
UNIT_INSTANCE = hw_orc.$(patsubst hw_%,u_%,$(UNIT))
UNIT_TESTS = test_gate.test_gate_jobs test_gate.test_gate_four_jobs

ifeq ($(GATE_SIM),1)

# cocotb half, entered for the build and once per test
SIM = icarus
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = hw_orc
ifeq ($(GATE_START),known)
SIM_BUILD = $(KNOWN_DIR)/sim
VERILOG_SOURCES = $(KNOWN_NETLIST) $(KNOWN_MACROS) $(CELL_MODELS)
else ifeq ($(GATE_START),unit)
SIM_BUILD = $(UNIT_DIR)/sim$(if $(filter 1,$(UNIT_DUMP)),_dump)
VERILOG_SOURCES = $(shell $(PYTHON) $(GATE_DIR)/rtl_files.py $(ROOT_DIR)/rtl/hw_orc.f --skip $(UNIT_LIST)) \
  $(UNIT_DIR)/netlist.v $(MACRO_MODELS) $(CELL_MODELS)
VERILOG_INCLUDE_DIRS = $(ROOT_DIR)/rtl/include
ifeq ($(UNIT_DUMP),1)
VERILOG_SOURCES += $(UNIT_DIR)/dump.v
COMPILE_ARGS += -s gate_dump
endif
else
SIM_BUILD = $(SIM_DIR)
VERILOG_SOURCES = $(NETLIST) $(MACRO_MODELS) $(CELL_MODELS)
endif
COMPILE_ARGS += -gno-specify
export ORC_INF_ENABLE = 1
export ORC_FLT_ENABLE = 1
export PYTHONPATH := $(GATE_DIR):$(ROOT_DIR)/dv/tb:$(ROOT_DIR)/dv/model:$(PYTHONPATH)
export PYTHONDONTWRITEBYTECODE = 1

include $(shell cocotb-config --makefiles)/Makefile.sim

sim-build: $(SIM_BUILD)/sim.vvp

else

SUB = $(MAKE) --no-print-directory -f $(GATE_DIR)/Makefile GATE_SIM=1 BUILD_DIR=$(BUILD_DIR) \
  GATE_NETLIST=$(GATE_NETLIST) FLOW_HOME=$(FLOW_HOME)
MEASURE = /usr/bin/time -f '%e s, peak %M KB'
KNOWN_ISSUES = $(ROOT_DIR)/dv/tb/known_issues.txt
listed = awk -v name="$(1)" '$$1 == name { found = 1 } END { exit !found }' $(KNOWN_ISSUES)

.PHONY: all models inputs cells netlist build known-netlist known-build unit unit-netlist unit-build FORCE clean

all: inputs cells build known-build
	@rm -f $(addprefix $(BUILD_DIR)/results/,$(addsuffix .xml,$(TESTS)))
	@$(MAKE) --no-print-directory -k $(addprefix run-,$(TESTS)) || true
	@$(PYTHON) $(GATE_DIR)/results.py $(BUILD_DIR)/results $(addprefix gate.,$(TESTS))

inputs: models
	@test -f $(GATE_NETLIST) || { echo "no netlist at $(GATE_NETLIST) (make synth writes it)"; exit 1; }

models:
	@for file in $(CELL_MODELS); do test -f $$file || { echo "no cell models at $$file"; exit 1; }; done
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(CELL_MODELS))" || { echo "no sequential cell models in $(CELL_DIR)"; exit 1; }

# the inlined cells against their models, on every input of 0, 1 and x, then the
# known-start flops on 0 and 1
cells: models
	@mkdir -p $(BUILD_DIR)/cells
	@$(PYTHON) $(GATE_DIR)/inline_cells.py --check --models $(CELL_MODELS) --out $(BUILD_DIR)/cells/check.v
	@iverilog -gno-specify -s tb_cells -o $(BUILD_DIR)/cells/check.vvp $(BUILD_DIR)/cells/check.v $(CELL_MODELS) \
	  > $(BUILD_DIR)/cells/compile.log 2>&1 || { cat $(BUILD_DIR)/cells/compile.log; exit 1; }
	@vvp -n $(BUILD_DIR)/cells/check.vvp > $(BUILD_DIR)/cells/check.log 2>&1; \
	  grep -v '\$$finish' $(BUILD_DIR)/cells/check.log; grep -q '^PASS' $(BUILD_DIR)/cells/check.log
	@$(PYTHON) $(GATE_DIR)/inline_cells.py --check --seed $(KNOWN_SEED) --models $(CELL_MODELS) \
	  --out $(BUILD_DIR)/cells/known.v
	@iverilog -gno-specify -s tb_known -o $(BUILD_DIR)/cells/known.vvp $(BUILD_DIR)/cells/known.v $(CELL_MODELS) \
	  > $(BUILD_DIR)/cells/known_compile.log 2>&1 || { cat $(BUILD_DIR)/cells/known_compile.log; exit 1; }
	@vvp -n $(BUILD_DIR)/cells/known.vvp > $(BUILD_DIR)/cells/known.log 2>&1; \
	  grep -v '\$$finish' $(BUILD_DIR)/cells/known.log; grep -q '^PASS' $(BUILD_DIR)/cells/known.log

netlist: $(NETLIST)

$(NETLIST): $(GATE_NETLIST) $(GATE_DIR)/inline_cells.py | inputs
	@mkdir -p $(BUILD_DIR)
	@echo "inlining the cells of $(GATE_NETLIST)"
	@$(MEASURE) $(PYTHON) $(GATE_DIR)/inline_cells.py --models $(CELL_MODELS) --netlist $(GATE_NETLIST) --out $@.part
	@mv $@.part $@

build: $(NETLIST)
	@echo "compiling the netlist with iverilog"
	@mkdir -p $(SIM_DIR)
	@$(MEASURE) $(SUB) sim-build > $(BUILD_DIR)/compile.log 2>&1; status=$$?; \
	  grep -v 'sorry: ifnone with an edge-sensitive path' $(BUILD_DIR)/compile.log; exit $$status

known-netlist: $(KNOWN_NETLIST)

$(KNOWN_NETLIST): $(GATE_NETLIST) $(GATE_DIR)/inline_cells.py $(MACRO_MODELS) | inputs
	@mkdir -p $(KNOWN_DIR)
	@echo "inlining the cells of $(GATE_NETLIST) with a known start from seed $(KNOWN_SEED)"
	@$(MEASURE) $(PYTHON) $(GATE_DIR)/inline_cells.py --models $(CELL_MODELS) --netlist $(GATE_NETLIST) \
	  --seed $(KNOWN_SEED) --macros $(MACRO_MODELS) --macro-out $(KNOWN_DIR)/macros --out $@.part
	@mv $@.part $@

known-build: $(KNOWN_NETLIST)
	@echo "compiling the known-start netlist with iverilog"
	@mkdir -p $(KNOWN_DIR)/sim
	@$(MEASURE) $(SUB) GATE_START=known sim-build > $(KNOWN_DIR)/compile.log 2>&1; status=$$?; \
	  grep -v 'sorry: ifnone with an edge-sensitive path' $(KNOWN_DIR)/compile.log; exit $$status

unit: cells unit-build
	@rm -f $(addprefix $(BUILD_DIR)/results/unit_$(UNIT_NAME).,$(addsuffix .xml,$(UNIT_TESTS)))
	@$(MAKE) --no-print-directory -k $(addprefix unit-run-,$(UNIT_TESTS)) || true
	@$(PYTHON) $(GATE_DIR)/results.py $(BUILD_DIR)/results $(addprefix unit_$(UNIT_NAME).,$(UNIT_TESTS))

unit-netlist: $(UNIT_DIR)/netlist.v

$(UNIT_DIR)/netlist.v: $(UNIT_NETLIST) $(GATE_DIR)/inline_cells.py $(UNIT_DIR)/start.txt | models
	@test -n "$(UNIT_LIST)" -a -n "$(UNIT_RTL)" || { echo "no file list or RTL for $(UNIT) in rtl/*/"; exit 1; }
	@mkdir -p $(UNIT_DIR)
	@echo "inlining the cells of $(UNIT_NETLIST)"
	@$(PYTHON) $(GATE_DIR)/inline_cells.py --models $(CELL_MODELS) --netlist $(UNIT_NETLIST) --top $(UNIT) \
	  --rtl $(UNIT_RTL) $(if $(UNIT_KNOWN),--seed $(UNIT_SEED) --known '$(UNIT_KNOWN)') --out $@.part
	@mv $@.part $@

# rewritten only when the pattern or the seed changes, so that the netlist follows them
$(UNIT_DIR)/start.txt: FORCE
	@mkdir -p $(UNIT_DIR)
	@echo '$(UNIT_KNOWN) $(UNIT_SEED)' | cmp -s - $@ || echo '$(UNIT_KNOWN) $(UNIT_SEED)' > $@

FORCE:

$(UNIT_NETLIST):
	@echo "no netlist at $@ (make -C syn unit TOP=$(UNIT) writes it)"; exit 1

# the dump goes to dump.vcd in the folder of each test run
$(UNIT_DIR)/dump.v:
	@mkdir -p $(UNIT_DIR)
	@printf 'module gate_dump;\n  initial begin\n    $$dumpfile("dump.vcd");\n    $$dumpvars(0, %s);\n  end\nendmodule\n' \
	  $(UNIT_INSTANCE) > $@

unit-build: $(UNIT_DIR)/netlist.v $(UNIT_DIR)/dump.v
	@echo "compiling $(UNIT) from its netlist with the RTL of the rest"
	@$(MEASURE) $(SUB) GATE_START=unit UNIT=$(UNIT) UNIT_NETLIST=$(UNIT_NETLIST) UNIT_DUMP=$(UNIT_DUMP) \
	  UNIT_KNOWN='$(UNIT_KNOWN)' UNIT_SEED=$(UNIT_SEED) sim-build \
	  > $(UNIT_DIR)/compile.log 2>&1; status=$$?; \
	  grep -v 'sorry: ifnone with an edge-sensitive path' $(UNIT_DIR)/compile.log; exit $$status

unit-run-%:
	@name=$*; module=$${name%%.*}; result=$(BUILD_DIR)/results/unit_$(UNIT_NAME).$$name; \
	mkdir -p $(BUILD_DIR)/results $(UNIT_DIR)/run/$$name; \
	rm -f $$result.xml; \
	cd $(UNIT_DIR)/run/$$name && \
	$(MEASURE) -o $$result.time $(SUB) GATE_START=unit UNIT=$(UNIT) UNIT_NETLIST=$(UNIT_NETLIST) UNIT_DUMP=$(UNIT_DUMP) \
	  UNIT_KNOWN='$(UNIT_KNOWN)' UNIT_SEED=$(UNIT_SEED) \
	  COCOTB_TEST_MODULES=$$module COCOTB_TEST_FILTER='^'"$$name"'$$$$' COCOTB_RESULTS_FILE=$$result.xml \
	  COCOTB_RANDOM_SEED=1 $$result.xml > $$result.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then echo "PASS $(UNIT_NAME) netlist $$name ($$(cat $$result.time))"; \
	elif $(call listed,unit_$(UNIT_NAME).$$name); then \
	  echo "FAIL $(UNIT_NAME) netlist $$name (listed in dv/tb/known_issues.txt, log $$result.log)"; \
	else echo "FAIL $(UNIT_NAME) netlist $$name (log $$result.log)"; fi; \
	exit $$status

# one simulation per test, on the known-start netlist for the tests named so
run-%:
	@name=$*; module=$${name%%.*}; \
	case $$name in *_known_start) start=known;; *) start=x;; esac; \
	mkdir -p $(BUILD_DIR)/results $(BUILD_DIR)/run/$$name; \
	rm -f $(BUILD_DIR)/results/gate.$$name.xml; \
	cd $(BUILD_DIR)/run/$$name && \
	$(MEASURE) -o $(BUILD_DIR)/results/gate.$$name.time $(SUB) GATE_START=$$start COCOTB_TEST_MODULES=$$module \
	  COCOTB_TEST_FILTER='^'"$$name"'$$$$' COCOTB_RESULTS_FILE=$(BUILD_DIR)/results/gate.$$name.xml \
	  COCOTB_RANDOM_SEED=1 $(BUILD_DIR)/results/gate.$$name.xml > $(BUILD_DIR)/results/gate.$$name.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then echo "PASS gate $$name ($$(cat $(BUILD_DIR)/results/gate.$$name.time))"; \
	elif $(call listed,gate.$$name); then \
	  echo "FAIL gate $$name (listed in dv/tb/known_issues.txt, log $(BUILD_DIR)/results/gate.$$name.log)"; \
	else echo "FAIL gate $$name (log $(BUILD_DIR)/results/gate.$$name.log)"; fi; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)

endif
