FLOW_HOME ?= /opt/orfs/flow
BUILD_DIR ?= $(abspath $(CURDIR)/../build/synth)
PYTHON ?= python3
TOP ?=
PARAMS ?=

# yosys-abc hangs when TMPDIR is a long path
export TMPDIR := /tmp

ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk

.PHONY: synth unit ports

synth:
	mkdir -p $(BUILD_DIR)/hw_orc
	cd $(BUILD_DIR)/hw_orc && $(ORFS) TOP=hw_orc clean_synth
	cd $(BUILD_DIR)/hw_orc && $(ORFS) TOP=hw_orc synth
	$(PYTHON) report.py $(BUILD_DIR)/hw_orc/reports/asap7/hw_orc/base

unit:
	@test -n "$(TOP)" || { echo "usage: make unit TOP=<module> [PARAMS='NAME=VALUE ...']"; exit 1; }
	mkdir -p $(BUILD_DIR)/$(TOP)
	cd $(BUILD_DIR)/$(TOP) && $(ORFS) TOP=$(TOP) clean_synth
	cd $(BUILD_DIR)/$(TOP) && $(ORFS) TOP=$(TOP) PARAMS="$(PARAMS)" synth
	$(PYTHON) report.py $(BUILD_DIR)/$(TOP)/reports/asap7/$(TOP)/base

# port paths of a unit synthesis, timed against the interface budget at the slow corner
ports:
	@test -n "$(TOP)" || { echo "usage: make ports TOP=<module>"; exit 1; }
	TOP=$(TOP) RUN=$(BUILD_DIR)/$(TOP) PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  openroad -no_init -threads 1 -exit ports.tcl
