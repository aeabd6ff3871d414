TB_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD_DIR ?= $(CURDIR)/../../build/tb
RTL_DIR ?= $(TB_DIR)/../../rtl
SVA_DIR ?= $(TB_DIR)/../sva
MODEL_DIR ?= $(TB_DIR)/../model
PYTHON ?= python3
JOBS ?= $(shell nproc)
# under a make -j that already runs, the builds and runs take their slots from its jobserver
PARALLEL = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
override BUILD_DIR := $(abspath $(BUILD_DIR))
override RTL_DIR := $(abspath $(RTL_DIR))
override SVA_DIR := $(abspath $(SVA_DIR))
INF_ENABLE ?= 1
FLT_ENABLE ?= 1
# line, branch and cover-property counts; every test run writes coverage.dat in its run folder
RTL_COVERAGE ?= 1

TEST_MODULES ?= test_build test_regs test_stream test_values test_patched test_filter test_output test_jobs \
  test_abort test_random test_patched_base test_filter_modes test_inflate test_ecc test_abort_all test_hostile \
  test_coverage test_backpressure test_edges test_windows test_rle_limits test_corrupt \
  test_stress test_select test_fill test_deflate_rules test_orc_files test_regs_edges test_overflow \
  test_write_rate
RATE_MODULES = test_rate test_write_rate

# module.test for every cocotb test found in the modules
list_tests = $(foreach m,$(1),$(addprefix $(m).,$(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' $(TB_DIR)/$(m).py)))

# per-build settings: main build, the builds without the filter, without inflate and without both,
# and the macro build: the main build with SYNTHESIS defined, so that every RAM wrapper of 4,096
# bits or more takes the macro branch that synthesis reads, built on the macro models of
# rtl/lib/macros; it runs without coverage counters, and the coverage figures come from the others
VARIANT ?= main
VARIANT_INF = $(INF_ENABLE)
VARIANT_FLT = $(FLT_ENABLE)
ifeq ($(VARIANT),macro)
  override RTL_COVERAGE = 0
endif
ifeq ($(VARIANT),noflt)
  VARIANT_FLT = 0
endif
ifeq ($(VARIANT),noinf)
  VARIANT_INF = 0
endif
ifeq ($(VARIANT),none)
  VARIANT_INF = 0
  VARIANT_FLT = 0
endif
ifeq ($(RTL_COVERAGE),1)
  SIM_DIR = $(BUILD_DIR)/sim_$(VARIANT)
else
  SIM_DIR = $(BUILD_DIR)/sim_$(VARIANT)_plain
endif

ifeq ($(ORC_SIM),1)

# cocotb half, entered once per build and once per test
SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = hw_orc
SIM_BUILD = $(SIM_DIR)
# test runs use the simulator as built and never start a rebuild of their own
ifeq ($(ORC_RUN),1)
  VERILOG_SOURCES =
else
  VERILOG_SOURCES = $(wildcard $(SVA_DIR)/*.sv)
  CUSTOM_COMPILE_DEPS = $(shell find $(RTL_DIR) -name '*.v' -o -name '*.vh' -o -name '*.f')
endif
COMPILE_ARGS += -F $(RTL_DIR)/hw_orc.f
COMPILE_ARGS += -GINF_ENABLE=$(VARIANT_INF) -GFLT_ENABLE=$(VARIANT_FLT)
COMPILE_ARGS += --assert --x-initial unique --x-assign unique
COMPILE_ARGS += $(TB_DIR)/checkers.vlt
ifeq ($(VARIANT),macro)
  COMPILE_ARGS += -DSYNTHESIS $(wildcard $(RTL_DIR)/lib/macros/*.v)
endif
# A planted fault is built with Verilator's warnings printed but not fatal, so that a fault
# that only lint would refuse still reaches a simulation; the product's builds keep them fatal.
ifeq ($(MUTANT_BUILD),1)
  COMPILE_ARGS += -Wno-fatal
endif
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user
endif
# the slow files hold only construction and coverage tables, which take minutes at -O1
BUILD_ARGS += OPT_FAST=-O2 OPT_SLOW=-O0
export ORC_INF_ENABLE = $(VARIANT_INF)
export ORC_FLT_ENABLE = $(VARIANT_FLT)
export PYTHONPATH := $(TB_DIR):$(MODEL_DIR):$(PYTHONPATH)
export PYTHONDONTWRITEBYTECODE = 1

include $(shell cocotb-config --makefiles)/Makefile.sim

sim-build: $(SIM_BUILD)/Vtop

else

MAIN_TESTS := $(call list_tests,$(TEST_MODULES))
NOFLT_TESTS := $(call list_tests,test_build) test_filter_modes.test_filter_modes_by_build \
  test_random.test_random_plain test_abort.test_reset_mid_traffic
NOINF_TESTS := $(call list_tests,test_build) test_stream.test_doc_chunk_headers test_random.test_random_plain \
  test_random.test_random_zlib test_abort.test_reset_mid_traffic
NONE_TESTS := $(call list_tests,test_build) test_stream.test_doc_chunk_headers test_random.test_random_plain \
  test_abort.test_reset_mid_traffic
# The macro build runs jobs through every macro-built RAM: inflate tables, fetch buffers and
# history, staging RAM, decoder queue, run buffer, bitmap buffer, landing RAM, ring and write
# buffers. The code tests fill the inflate tables past their first macro row, which zlib's own
# streams of short codes seldom read, because a root entry of a code of up to 7 bits repeats
# every 128 entries.
MACRO_TESTS := $(call list_tests,test_build) test_random.test_random_plain test_random.test_random_zlib \
  test_random.test_random_faults test_inflate.test_inflate_four_jobs test_jobs.test_four_jobs_in_flight \
  test_select.test_select_bitmap_fills test_filter_modes.test_filter_every_mode test_abort.test_reset_mid_traffic \
  test_edges.test_edge_inflate_codes test_edges.test_edge_inflate_longest_codes test_edges.test_edge_inflate_sparse_codes \
  test_edges.test_edge_inflate_length_repeats test_edges.test_edge_inflate_strategies \
  test_deflate_rules.test_deflate_rules_codes test_deflate_rules.test_deflate_rules_sequences
RATE_TESTS := $(call list_tests,$(RATE_MODULES)) test_abort_all.test_abort_all_idle_rate \
  test_abort_all.test_recovery_rate test_abort_all.test_abort_all_full_ring_rate
SUB = $(MAKE) --no-print-directory -f $(TB_DIR)/Makefile ORC_SIM=1 BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) \
  RTL_COVERAGE=$(RTL_COVERAGE)
# the macro build's runs carry no coverage counters and are left out
COVERAGE_RUNS = $(addprefix main.,$(MAIN_TESTS)) $(addprefix noflt.,$(NOFLT_TESTS)) \
  $(addprefix noinf.,$(NOINF_TESTS)) $(addprefix none.,$(NONE_TESTS))

.PHONY: test rate build build-main build-noflt build-noinf build-none build-macro mutant-build mutant-run coverage-data clean

# rate figures and planted-fault runs need no coverage and run faster without it; the value
# is exported because these targets build and run through a second make
rate mutant-build mutant-run: export RTL_COVERAGE = 0
# abort-all on a full ring at the target latency and at 1,500-cycle write responses, six trials of each case
rate: export ABORT_ALL_LATENCIES = 150,1500
rate: export ABORT_ALL_TRIALS = 18

test: build
	@rm -rf $(BUILD_DIR)/results && mkdir -p $(BUILD_DIR)/results
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(addprefix run-main+,$(MAIN_TESTS)) \
	  $(addprefix run-noflt+,$(NOFLT_TESTS)) $(addprefix run-noinf+,$(NOINF_TESTS)) \
	  $(addprefix run-none+,$(NONE_TESTS)) $(addprefix run-macro+,$(MACRO_TESTS)) || true
	@$(PYTHON) $(TB_DIR)/summary.py $(BUILD_DIR)/results $(addprefix main.,$(MAIN_TESTS)) \
	  $(addprefix noflt.,$(NOFLT_TESTS)) $(addprefix noinf.,$(NOINF_TESTS)) $(addprefix none.,$(NONE_TESTS)) \
	  $(addprefix macro.,$(MACRO_TESTS))

rate:
	@$(MAKE) --no-print-directory $(PARALLEL) build-main
	@rm -rf $(BUILD_DIR)/results && mkdir -p $(BUILD_DIR)/results
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(addprefix run-main+,$(RATE_TESTS)) || true
	@cat $(addprefix $(BUILD_DIR)/results/main.,$(addsuffix .log,$(RATE_TESTS))) | grep -h '^RATE' || true
	@$(PYTHON) $(TB_DIR)/summary.py $(BUILD_DIR)/results $(addprefix main.,$(RATE_TESTS))

build:
	@$(MAKE) --no-print-directory $(PARALLEL) build-main build-noflt build-noinf build-none build-macro

build-main:
	@$(SUB) VARIANT=main sim-build

build-noflt:
	@$(SUB) VARIANT=noflt sim-build

build-noinf:
	@$(SUB) VARIANT=noinf sim-build

build-none:
	@$(SUB) VARIANT=none sim-build

build-macro:
	@$(SUB) VARIANT=macro sim-build

# one simulation per test, seeded from its name
run-%:
	@variant=$(firstword $(subst +, ,$*)); name=$(lastword $(subst +, ,$*)); \
	module=$${name%%.*}; test=$${name#*.}; \
	seed=$$(( $$(printf '%s' "$$name" | cksum | cut -d' ' -f1) % 1000000 + 1 )); \
	mkdir -p $(BUILD_DIR)/run/$$variant.$$name; \
	rm -f $(BUILD_DIR)/results/$$variant.$$name.xml $(BUILD_DIR)/run/$$variant.$$name/coverage.dat; \
	cd $(BUILD_DIR)/run/$$variant.$$name && \
	$(SUB) ORC_RUN=1 VARIANT=$$variant COCOTB_TEST_MODULES=$$module COCOTB_TEST_FILTER='^'"$$module.$$test"'$$$$'  \
	  COCOTB_RESULTS_FILE=$(BUILD_DIR)/results/$$variant.$$name.xml COCOTB_RANDOM_SEED=$$seed \
	  SIM_ARGS="+verilator+seed+$$seed +verilator+rand+reset+2" \
	  $(BUILD_DIR)/results/$$variant.$$name.xml > $(BUILD_DIR)/results/$$variant.$$name.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then echo "PASS $$variant $$name"; else echo "FAIL $$variant $$name (log $(BUILD_DIR)/results/$$variant.$$name.log)"; fi; \
	exit $$status

# planted-fault runs: MUTANT_TEST names a test as module.test or test
# planted faults outside hw_inf run on the build without inflate, which builds faster, unless
# their tests need the engines
MUTANT_VARIANT ?= noinf

mutant-build: export MUTANT_BUILD = 1
mutant-build:
	@$(MAKE) --no-print-directory $(PARALLEL) build-$(MUTANT_VARIANT)

mutant-run:
	@name="$(MUTANT_TEST)"; \
	case "$$name" in *.*) ;; *) module=$$(grep -l "^async def $$name(" $(TB_DIR)/test_*.py | head -1); \
	  name="$$(basename $$module .py).$$name";; esac; \
	mkdir -p $(BUILD_DIR)/results; \
	$(MAKE) --no-print-directory run-$(MUTANT_VARIANT)+$$name; \
	$(PYTHON) $(TB_DIR)/summary.py $(BUILD_DIR)/results $(MUTANT_VARIANT).$$name

# coverage of every regression run as the last test run left it; runs whose data is missing are run here
coverage_missing = $(foreach r,$(COVERAGE_RUNS),$(if $(wildcard $(BUILD_DIR)/run/$(r)/coverage.dat),,$(r)))
run_target = run-$(firstword $(subst ., ,$(1)))+$(patsubst $(firstword $(subst ., ,$(1))).%,%,$(1))

coverage-data:
	@if [ -n "$(strip $(coverage_missing))" ]; then \
	  echo "coverage: running $(words $(coverage_missing)) tests without data"; \
	  mkdir -p $(BUILD_DIR)/results; \
	  $(MAKE) --no-print-directory $(PARALLEL) $(addprefix build-,$(sort $(foreach r,$(coverage_missing),$(firstword $(subst ., ,$(r)))))) && \
	  $(MAKE) --no-print-directory -k $(PARALLEL) $(foreach r,$(coverage_missing),$(call run_target,$(r))) || true; \
	fi
	@printf '%s\n' $(addsuffix /coverage.dat,$(addprefix $(BUILD_DIR)/run/,$(COVERAGE_RUNS))) > $(BUILD_DIR)/coverage_files.txt

clean:
	rm -rf $(BUILD_DIR)

endif
