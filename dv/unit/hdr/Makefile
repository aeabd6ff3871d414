BUILD_DIR ?= /work/build/hdr
REPO := $(abspath ../../..)

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = hw_hdr
COCOTB_TEST_MODULES = test_hdr
SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml

VERILOG_SOURCES = $(addprefix $(REPO)/rtl/lib/,$(shell cat $(REPO)/rtl/lib/hw_lib.f)) \
	$(addprefix $(REPO)/rtl/hdr/,$(shell cat $(REPO)/rtl/hdr/hw_hdr.f)) \
	$(REPO)/dv/sva/hw_hdr_sva.sv
COMPILE_ARGS += -I$(REPO)/rtl/include --assert -Wno-fatal -Wno-lint -Wno-style

# run serially so that a stale results file can never pass for a new run
.PHONY: test
test:
	mkdir -p $(BUILD_DIR)
	rm -f $(COCOTB_RESULTS_FILE)
	$(MAKE) -j1 BUILD_ARGS=-j$(shell nproc) $(COCOTB_RESULTS_FILE)
	test -f $(COCOTB_RESULTS_FILE)

include $(shell cocotb-config --makefiles)/Makefile.sim
