# shipped builds: INF_ENABLE and FLT_ENABLE per name
BUILDS ?= inf1_flt1 inf1_flt0 inf0_flt1 inf0_flt0
BUILD_DIR ?= $(CURDIR)/build
PYTHON ?= python3
export TMPDIR ?= /tmp
# one object cache in the build folder for every simulator build, which spares a planted
# fault's build all the generated files that its line leaves unchanged
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

# shell fragment: parameters of build $$b
PARAMS = inf=$${b\#inf}; inf=$${inf%%_*}; flt=$${b\#\#*flt}; params="-GINF_ENABLE=$$inf -GFLT_ENABLE=$$flt"

RTL_FILES = $(shell find rtl -name '*.v' | sort)
UNITS = hw_job hw_chk hw_inf hw_stg hw_hdr hw_dec hw_flt
SVA_FILES = $(wildcard dv/sva/*.sv)

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-model test-unit test-top coverage rate mutants mutants-draw synth gate clean

all: lint elab test

lint: lint-verilator lint-slang lint-format

# UNUSEDPARAM is waived because the shared localparam include files define more names
# than any one module uses
VERILATOR_LINT = verilator --lint-only -Wall -Wno-UNUSEDPARAM

# one target per build and per unit, so that make -j runs them side by side
LINT_VERILATOR = $(addprefix lint-verilator-,$(BUILDS))
LINT_MACRO = $(addprefix lint-macro-,$(BUILDS))
LINT_SLANG = $(addprefix lint-slang-,$(BUILDS))
ELAB_BUILDS = $(addprefix elab-,$(BUILDS))
ELAB_UNITS = $(addprefix boundary-,$(UNITS))
.PHONY: $(LINT_VERILATOR) $(LINT_MACRO) $(LINT_SLANG) $(ELAB_BUILDS) $(ELAB_UNITS)

lint-verilator: $(LINT_VERILATOR) $(LINT_MACRO)

$(LINT_VERILATOR): lint-verilator-%:
	@b=$*; $(PARAMS); echo "verilator lint $$b"; \
	  $(VERILATOR_LINT) -F rtl/hw_orc.f --top-module hw_orc $$params

# the RAM wrappers' macro branch, which only a build with SYNTHESIS compiles
$(LINT_MACRO): lint-macro-%:
	@b=$*; $(PARAMS); echo "verilator lint $$b with SYNTHESIS"; \
	  $(VERILATOR_LINT) -DSYNTHESIS -F rtl/hw_orc.f $(wildcard rtl/lib/macros/*.v) --top-module hw_orc $$params

lint-slang: $(LINT_SLANG)

$(LINT_SLANG): lint-slang-%:
	@b=$*; $(PARAMS); echo "slang $$b"; \
	  slang -q -F rtl/hw_orc.f --top hw_orc $$params && \
	  echo "slang $$b with SYNTHESIS" && \
	  slang -q -D SYNTHESIS -F rtl/hw_orc.f $(wildcard rtl/lib/macros/*.v) --top hw_orc $$params

lint-format:
	@status=0; for f in $(RTL_FILES); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; status=1; }; \
	done; exit $$status

elab: $(ELAB_BUILDS) $(ELAB_UNITS)

$(ELAB_BUILDS): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@b=$*; $(PARAMS); echo "yosys elab $$b"; \
	  yosys -q -l $(BUILD_DIR)/elab/$$b.log -p "read_slang -F rtl/hw_orc.f $(wildcard rtl/lib/macros/*.v) --top hw_orc $$params; script scripts/elab.ys" >/dev/null

$(ELAB_UNITS): boundary-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "yosys boundary $*"
	@yosys -q -l $(BUILD_DIR)/elab/boundary_$*.log -p "read_slang -F rtl/hw_orc.f $(wildcard rtl/lib/macros/*.v) --top $*; script scripts/boundary.ys" >/dev/null || \
	  { echo "$*: an input reaches an output through logic, see $(BUILD_DIR)/elab/boundary_$*.log"; exit 1; }

test: test-model test-unit test-top

test-model:
	cd dv/model && $(PYTHON) -m pytest -q tests

UNIT_TESTS = stg hdr inf dec chk flt
.PHONY: $(addprefix test-unit-,$(UNIT_TESTS)) $(addprefix coverage-unit-,$(UNIT_TESTS)) coverage-top

test-unit: $(addprefix test-unit-,$(UNIT_TESTS))

$(addprefix test-unit-,$(UNIT_TESTS)): test-unit-%:
	$(MAKE) -C dv/unit/$* test BUILD_DIR=$(BUILD_DIR)/unit_$*

test-top:
	$(MAKE) -C dv/tb test BUILD_DIR=$(BUILD_DIR)/tb

# merges the coverage that the unit and top-level runs of make test wrote, running any run without data
coverage: coverage-top $(addprefix coverage-unit-,$(UNIT_TESTS))
	$(PYTHON) dv/coverage/report.py --out $(BUILD_DIR)/coverage $(BUILD_DIR)/tb/coverage_files.txt \
	  $(addsuffix /coverage_files.txt,$(addprefix $(BUILD_DIR)/unit_,$(UNIT_TESTS)))

coverage-top:
	$(MAKE) -C dv/tb coverage-data BUILD_DIR=$(BUILD_DIR)/tb

$(addprefix coverage-unit-,$(UNIT_TESTS)): coverage-unit-%:
	$(MAKE) -C dv/unit/$* coverage-data BUILD_DIR=$(BUILD_DIR)/unit_$*

# in one make -j with the tests, each collection waits for the runs that write its data
ifneq ($(filter test test-top,$(MAKECMDGOALS)),)
coverage-top: | test-top
endif
ifneq ($(filter test test-unit,$(MAKECMDGOALS)),)
$(addprefix coverage-unit-,$(UNIT_TESTS)): coverage-unit-%: | test-unit-%
endif

rate:
	$(MAKE) -C dv/tb rate BUILD_DIR=$(BUILD_DIR)/tb_rate

# MUTANT_ARGS can name rows and --jobs, for example MUTANT_ARGS="--jobs 2 M10 M18"
mutants:
	$(PYTHON) dv/mutants/run.py --build-dir $(BUILD_DIR)/mutants $(MUTANT_ARGS)

synth:
	$(MAKE) -C syn synth BUILD_DIR=$(BUILD_DIR)/synth

# layout of every partition in syn/Makefile, one at a time (hours; not run by CI)
pnr:
	$(MAKE) -C syn pnr PNR_DIR=$(BUILD_DIR)/pnr

# checks on the netlist that make synth writes; CI runs no synthesis, so it leaves them out
GATE_NETLIST ?= $(BUILD_DIR)/synth/hw_orc/results/asap7/hw_orc/base/1_2_yosys.v

gate:
	$(MAKE) -C dv/gate all BUILD_DIR=$(BUILD_DIR)/gate GATE_NETLIST=$(abspath $(GATE_NETLIST))

.PHONY: formal pnr gate

# proofs as name:sby file:tasks; any result other than PASS (a time-out too) fails, and each
# task prints its mode and, where set, its depth
FORMAL_RUNS = stg:dv/formal/stg/hw_stg.sby:prove,progress,cover \
  job_table:dv/formal/job/hw_job_table.sby:prove,cover \
  job_rd:dv/formal/job/hw_job_rd.sby:own,land,deliver,cover \
  job_wr:dv/formal/job/hw_job_wr.sby:output,bitmap,window,data,cover \
  inf_copy:dv/formal/inf/hw_inf_copy.sby:prove,cover

comma = ,
formal_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(FORMAL_RUNS))))
FORMAL_TASKS = $(foreach run,$(FORMAL_RUNS),$(foreach task,$(subst $(comma), ,$(word 3,$(subst :, ,$(run)))), \
  formal-$(word 1,$(subst :, ,$(run))).$(task)))
.PHONY: $(FORMAL_TASKS)

# every task is its own job under make -j, the cover tasks first because they run longest.
# sby is kept off the jobserver of make, because its time-out runs from the start of the task
# and would count the wait for a slot. Each task has its own work folder (-d), so that no two
# runs share the status database that --prefix sets up
formal: $(filter %.cover,$(FORMAL_TASKS)) $(filter-out %.cover,$(FORMAL_TASKS))

$(FORMAL_TASKS): formal-%:
	@mkdir -p $(BUILD_DIR)/formal
	@name=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); file=$(call formal_field,$(basename $*),2); \
	  MAKEFLAGS= sby -f -j 2 -d $(BUILD_DIR)/formal/$${name}_$$task $$file $$task > $(BUILD_DIR)/formal/$${name}_$$task.log 2>&1; \
	  mode=$$(sed -n "s/^\($$task: \)\{0,1\}mode //p" $$file | tail -n 1); \
	  depth=$$(sed -n "s/^\($$task: \)\{0,1\}depth //p" $$file | tail -n 1); \
	  result=$$(head -n 1 $(BUILD_DIR)/formal/$${name}_$$task/status 2>/dev/null | cut -d ' ' -f 1); \
	  echo "formal $$name $$task: $${result:-NO RESULT} ($$mode$${depth:+, depth $$depth})"; \
	  test -f $(BUILD_DIR)/formal/$${name}_$$task/PASS || { echo "formal $$name $$task did not pass"; exit 1; }

clean:
	rm -rf $(BUILD_DIR)
