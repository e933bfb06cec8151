# Top-level testbench of the regulator

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/sim.mk

BUILD ?= $(ROOT)/build/mbr
SEED ?= 1
JOBS ?= 3
SUB_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
RUN_TIMEOUT ?= 600
VERILATOR ?= verilator
SIM_COCOTB_CMD := $(SIM_COCOTB)

RTL_LIST := $(ROOT)/rtl/mbr/crl_mbr.f
TB_TOP := $(ROOT)/dv/mbr/tb/crl_mbr_tb_top.sv
TESTS_DIR := $(ROOT)/dv/mbr/tests
MODEL_DIR := $(ROOT)/dv/mbr/model
KNOWN := $(TESTS_DIR)/known_failures.txt
SUMMARY := $(PYTHON) $(ROOT)/dv/tests/summary.py --known $(KNOWN) --known-doc doc/mbr/known_issues.rst

# One run per module, and one per seed of the random test (MODULE.SEED)
RANDOM_SEEDS ?= 1 2 3 4
MODULES := test_mbr_smoke test_mbr_reset test_mbr_perf test_mbr_review test_mbr_directed
RUNS := $(MODULES) $(addprefix test_mbr_random.,$(RANDOM_SEEDS))
SIM_RUNS := $(foreach r,$(RUNS),$(BUILD)/tb/mbr/$(r)/results.xml)
VL_RUNS := $(foreach r,$(RUNS),$(BUILD)/tb-verilator/mbr/$(r)/results.xml)

run_env = COCOTB_TOPLEVEL=crl_mbr_tb_top COCOTB_TEST_MODULES=$(basename $(1)) COCOTB_RANDOM_SEED=$(SEED) \
	PYTHONPATH=$(TESTS_DIR):$(MODEL_DIR) MBR_SEED=$(if $(suffix $(1)),$(subst .,,$(suffix $(1))),$(SEED)) \
	MBR_RESULTS_DIR=$(2) COCOTB_RESULTS_FILE=$(2)/results.xml

.PHONY: test test-verilator runs verilator-runs model-test

test: model-test
	@rm -f $(SIM_RUNS)
	-@$(MAKE) --no-print-directory -k $(SUB_JOBS) -f $(firstword $(MAKEFILE_LIST)) runs
	@$(SUMMARY) --results $(BUILD)/results.txt --title "regulator, simulator" $(SIM_RUNS)

model-test:
	@cd $(MODEL_DIR) && $(PYTHON) -m pytest -q -p no:cacheprovider test_mbr_model.py

runs: $(SIM_RUNS)

$(BUILD)/tb/mbr/%/results.xml:
	@mkdir -p $(@D)
	@rm -f $(@D)/measurements.json $(@D)/coverage.yml $(@D)/sim.rc
	@echo "run $*"
	@cd $(@D) && $(call run_env,$*,$(@D)) timeout $(RUN_TIMEOUT) env $(SIM_COCOTB_CMD) \
		$(call SIM_FILE_LIST,$(RTL_LIST)) $(TB_TOP) $(call SIM_TOP,crl_mbr_tb_top) \
		$(call SIM_RANDOM_START,$(SEED),crl_mbr) > sim.log 2>&1; echo $$? > sim.rc

# Verilator with line and user coverage, the same runs
COCOTB_LIB_DIR := $(shell $(PYTHON) -m cocotb_tools.config --lib-dir)
COCOTB_SHARE := $(shell $(PYTHON) -m cocotb_tools.config --share)
VL_GPI_USERS := $(shell $(PYTHON) -m cocotb_tools.config --libpython);$(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)
VL_PYTHON := $(shell $(PYTHON) -c 'import sys; print(sys.executable)')
VL_RUN_TIMEOUT ?= 1800
VL_FLAGS := --vpi --public-flat-rw --prefix Vtop -o Vtop --timescale 1ns/1ps --assert \
	--coverage-line --coverage-user --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
VL_MODEL := $(BUILD)/tb-verilator/mbr/obj/Vtop

test-verilator:
	@rm -f $(VL_RUNS)
	-@$(MAKE) --no-print-directory -k $(SUB_JOBS) -f $(firstword $(MAKEFILE_LIST)) verilator-runs
	@$(SUMMARY) --results $(BUILD)/results-verilator.txt --title "regulator, Verilator" $(VL_RUNS)

verilator-runs: $(VL_RUNS)

$(VL_MODEL): $(wildcard $(ROOT)/rtl/mbr/*.sv) $(RTL_LIST) $(TB_TOP)
	@mkdir -p $(@D)
	@echo "verilate regulator"
	@cd $(ROOT)/rtl/mbr && $(VERILATOR) -cc --exe -Mdir $(@D) --top-module crl_mbr_tb_top $(VL_FLAGS) \
		-LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
		-F $(RTL_LIST) $(TB_TOP) $(COCOTB_SHARE)/lib/verilator/verilator.cpp > $(@D)/verilate.log 2>&1
	@$(MAKE) --no-print-directory -s $(SUB_JOBS) -C $(@D) -f Vtop.mk > $(@D)/build.log 2>&1

$(BUILD)/tb-verilator/mbr/%/results.xml: $(VL_MODEL)
	@mkdir -p $(@D)
	@rm -f $(@D)/measurements.json $(@D)/coverage.yml $(@D)/sim.rc
	@echo "run $* (Verilator)"
	@cd $(@D) && $(call run_env,$*,$(@D)) PYGPI_PYTHON_BIN=$(VL_PYTHON) GPI_USERS='$(VL_GPI_USERS)' \
		timeout $(VL_RUN_TIMEOUT) $< +verilator+rand+reset+2 +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(@D)/coverage.dat > sim.log 2>&1; echo $$? > sim.rc

# Gate-level run of a regulator netlist from unknown values, with the platform's cell models
# and the macro models of dv/macros (not run in CI). The netlist is the simulation top and the
# test drives its ports itself.
include $(ROOT)/syn/asap7.mk
GATE_NETLIST ?= $(ROOT)/build/pnr-mbr/results/asap7/crl_mbr/base/6_final.v
GATE_NAME ?= routed
GATE_RUN := $(BUILD)/tb/gate/$(GATE_NAME)/results.xml
GATE_TIMEOUT ?= 3600

.PHONY: gate
gate:
	@test -f $(GATE_NETLIST) || { echo "netlist $(GATE_NETLIST) is missing"; exit 1; }
	@rm -f $(GATE_RUN)
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(GATE_RUN)
	@$(SUMMARY) --results $(BUILD)/results-gate-$(GATE_NAME).txt --title "regulator, gate level ($(GATE_NAME))" \
		$(GATE_RUN)

$(GATE_RUN):
	@mkdir -p $(@D)
	@rm -f $(@D)/sim.rc
	@echo "run gate level $(GATE_NAME)"
	@cd $(@D) && COCOTB_TOPLEVEL=crl_mbr COCOTB_TEST_MODULES=test_mbr_gate COCOTB_RANDOM_SEED=$(SEED) \
		PYTHONPATH=$(TESTS_DIR) COCOTB_RESULTS_FILE=$@ timeout $(GATE_TIMEOUT) env $(SIM_COCOTB_CMD) \
		$(SIM_NETLIST_OPTIONS) $(GATE_NETLIST) $(ASAP7_CELL_MODELS) $(wildcard $(ROOT)/dv/macros/*.v) \
		$(call SIM_TOP,crl_mbr) > sim.log 2>&1; echo $$? > sim.rc
