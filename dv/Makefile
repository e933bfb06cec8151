# Top-level testbench of the slice

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(ROOT)/tools/tools.mk
ifndef SIM_RANDOM_START
include $(ROOT)/tools/sim.mk
endif

BUILD ?= $(ROOT)/build
RESULTS ?= $(BUILD)/results.txt
SEED ?= 1
JOBS ?= $(shell nproc)
# A make that already holds job slots from its caller takes no new pool
SUB_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
RUN_TIMEOUT ?= 900
VERILATOR ?= verilator

# Expanded once, because they call Python
SIM_COCOTB_CMD := $(SIM_COCOTB)

RTL_DIR ?= $(ROOT)/rtl
TB_TOP := $(ROOT)/dv/tb/crl_tb_top.sv
TESTS_DIR := $(ROOT)/dv/tests
MODEL_DIR := $(ROOT)/dv/model

# Builds: file list, SETS, MSHRS, predictor, join, feedback
BUILDS := default lean small
default_CONFIG := crl_default.f 2048 48 1 1 1
lean_CONFIG := crl_lean.f 2048 48 0 0 0
small_CONFIG := crl_default.f 256 16 1 1 1

# The whole suite runs on both shipped builds, and the tests that do not depend on
# size run again on the small build, where MSHRs and WBB slots run out sooner.
SUITE := test_smoke test_serial test_errors test_reset test_review test_random test_perf test_partitions test_protocol \
	test_predictor test_feedback test_join test_maint test_walk test_ready
COVERAGE_TESTS := test_coverage_regs test_coverage_corners
default_MODULES := $(SUITE) $(COVERAGE_TESTS)
lean_MODULES := $(SUITE) $(COVERAGE_TESTS)
small_MODULES := test_smoke test_random test_review test_serial test_reset test_partitions test_protocol test_maint \
	test_walk test_ready

# Long modules run in parts, so that no single run holds up the suite. Part K of N runs every
# Nth test of the file from the Kth, and the last part runs every test that no other part
# names, so a test the file's text does not show is never left out.
test_maint_PARTS := 4

config = $(word $(2),$($(1)_CONFIG))

# Runs of a module: the module, or MODULE.K for each of its parts
runs = $(if $($(1)_PARTS),$(addprefix $(1).,$(shell seq $($(1)_PARTS))),$(1))
test_names = $(shell sed -n 's/^[[:space:]]*async def \(test_[A-Za-z0-9_]*\).*/\1/p' $(TESTS_DIR)/$(1).py \
	| awk '(NR - 1) % $(3) $(4) $(2) - 1')
empty :=
bar_list = $(subst $(empty) $(empty),|,$(strip $(1)))
part_filter = $(if $(filter $(2),$(3)), \
	COCOTB_TEST_FILTER='^$(1)\.(?!($(call bar_list,$(call test_names,$(1),$(3),$(3),!=)))\b)', \
	COCOTB_TEST_FILTER='^$(1)\.($(call bar_list,$(call test_names,$(1),$(2),$(3),==)))\b')
test_filter = $(if $(suffix $(1)),$(call part_filter,$(basename $(1)),$(subst .,,$(suffix $(1))),$($(basename $(1))_PARTS)))

sim_env = COCOTB_TOPLEVEL=crl_tb_top COCOTB_TEST_MODULES=$(basename $(2)) $(call test_filter,$(2)) \
	COCOTB_RANDOM_SEED=$(SEED) \
	PYTHONPATH=$(TESTS_DIR):$(MODEL_DIR) CRL_BUILD=$(1) CRL_SEED=$(SEED) \
	CRL_SETS=$(call config,$(1),2) CRL_MSHRS=$(call config,$(1),3) \
	CRL_PREDICTOR=$(call config,$(1),4) CRL_JOIN=$(call config,$(1),5) \
	CRL_FEEDBACK=$(call config,$(1),6)

BUILD_RUNS = $(foreach m,$($(1)_MODULES),$(call runs,$(m)))
SIM_RUNS := $(foreach b,$(BUILDS),$(foreach r,$(call BUILD_RUNS,$(b)),$(BUILD)/tb/$(b)/$(r)/results.xml))
VL_RUNS := $(foreach b,$(BUILDS),$(foreach r,$(call BUILD_RUNS,$(b)),$(BUILD)/tb-verilator/$(b)/$(r)/results.xml))

# Random soak, one run per build and seed, and one per directed case in dv/tests/cases. CI runs
# SOAK_CI_SEEDS on every build, and make soak runs SEEDS more seeds from SOAK_FIRST_SEED.
SOAK_BUILDS ?= $(BUILDS)
SOAK_CI_SEEDS ?= 1 2 3 4
SEEDS ?= 10
SOAK_FIRST_SEED ?= 1001
SOAK_SEEDS := $(shell seq $(SOAK_FIRST_SEED) $$(($(SOAK_FIRST_SEED) + $(SEEDS) - 1)))
SOAK_CASES := $(wildcard $(TESTS_DIR)/cases/soak-*.txt)
SOAK_REQUIRE := --require-cover 'top.soak.=soak-[0-9]+'

define soak_run
$(BUILD)/tb/$(1)/$(2)/results.xml:
	@mkdir -p $$(@D)
	@rm -f $$(@D)/measurements.json $$(@D)/coverage.yml $$(@D)/sim.rc
	@echo "run $(1) $(2)"
	@cd $$(@D) && $(call sim_env,$(1),test_soak) $(3) CRL_RESULTS_DIR=$$(@D) COCOTB_RESULTS_FILE=$$@ \
		timeout $(RUN_TIMEOUT) env $(SIM_COCOTB_CMD) $(call SIM_FILE_LIST,$(RTL_DIR)/$(call config,$(1),1)) \
		$(TB_TOP) --top crl_tb_top \
		$(call SIM_PARAM,SETS,$(call config,$(1),2)) $(call SIM_PARAM,MSHRS,$(call config,$(1),3)) \
		$(call SIM_RANDOM_START,$(SEED),crl_llc_slice) > sim.log 2>&1; echo $$$$? > sim.rc
endef

# A case file soak-BUILD-NAME.txt runs on the build its name gives.
soak_case_build = $(word 2,$(subst -, ,$(notdir $(1))))
SOAK_CI_RUNS := $(foreach b,$(SOAK_BUILDS),$(foreach s,$(SOAK_CI_SEEDS),$(BUILD)/tb/$(b)/soak-$(s)/results.xml)) \
	$(foreach c,$(SOAK_CASES),$(BUILD)/tb/$(call soak_case_build,$(c))/$(basename $(notdir $(c)))/results.xml)
SOAK_RUNS := $(foreach b,$(SOAK_BUILDS),$(foreach s,$(SOAK_SEEDS),$(BUILD)/tb/$(b)/soak-$(s)/results.xml))

$(foreach b,$(SOAK_BUILDS),$(foreach s,$(sort $(SOAK_CI_SEEDS) $(SOAK_SEEDS)),$(eval $(call soak_run,$(b),soak-$(s),CRL_SOAK_SEED=$(s)))))
$(foreach c,$(SOAK_CASES),$(eval $(call soak_run,$(call soak_case_build,$(c)),$(basename $(notdir $(c))),CRL_SOAK_CASE=$(c))))
SIM_RUNS += $(SOAK_CI_RUNS)
VL_RUNS += $(foreach b,$(SOAK_BUILDS),$(foreach s,$(SOAK_CI_SEEDS),$(BUILD)/tb-verilator/$(b)/soak-$(s)/results.xml))

.PHONY: soak soak-runs
soak:
	@rm -f $(SOAK_RUNS)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) -f $(firstword $(MAKEFILE_LIST)) soak-runs
	@$(PYTHON) $(TESTS_DIR)/summary.py --known $(TESTS_DIR)/known_failures.txt --results $(BUILD)/results-soak.txt \
		--title soak $(SOAK_REQUIRE) $(SOAK_RUNS)

soak-runs: $(SOAK_RUNS)

.PHONY: test test-verilator runs verilator-runs coverage

test:
	@rm -f $(SIM_RUNS)
	-@$(MAKE) --no-print-directory -k $(SUB_JOBS) -f $(firstword $(MAKEFILE_LIST)) runs
	@$(PYTHON) $(TESTS_DIR)/summary.py --known $(TESTS_DIR)/known_failures.txt --results $(RESULTS) --title simulator \
		$(SOAK_REQUIRE) $(SIM_RUNS)

runs: $(SIM_RUNS)

test-verilator:
	@rm -f $(VL_RUNS)
	-@$(MAKE) --no-print-directory -k $(SUB_JOBS) -f $(firstword $(MAKEFILE_LIST)) verilator-runs
	@$(PYTHON) $(TESTS_DIR)/summary.py --known $(TESTS_DIR)/known_failures.txt --results $(BUILD)/results-verilator.txt --title Verilator $(VL_RUNS)

verilator-runs: $(VL_RUNS)

# Simulator runs, one per build and test module or part. The whole module of a split one
# stays a target, for single runs such as the mutants'.
define sim_run
$(BUILD)/tb/$(1)/$(2)/results.xml:
	@mkdir -p $$(@D)
	@rm -f $$(@D)/measurements.json $$(@D)/coverage.yml $$(@D)/sim.rc
	@echo "run $(1) $(2)"
	@cd $$(@D) && $(call sim_env,$(1),$(2)) CRL_RESULTS_DIR=$$(@D) COCOTB_RESULTS_FILE=$$@ \
		timeout $(RUN_TIMEOUT) env $(SIM_COCOTB_CMD) $(call SIM_FILE_LIST,$(RTL_DIR)/$(call config,$(1),1)) \
		$(TB_TOP) --top crl_tb_top \
		$(call SIM_PARAM,SETS,$(call config,$(1),2)) $(call SIM_PARAM,MSHRS,$(call config,$(1),3)) \
		$(call SIM_RANDOM_START,$(SEED),crl_llc_slice) > sim.log 2>&1; echo $$$$? > sim.rc
endef
$(foreach b,$(BUILDS),$(foreach r,$(sort $($(b)_MODULES) $(call BUILD_RUNS,$(b))),$(eval $(call sim_run,$(b),$(r)))))

# The isolation target streams four slice capacities, so it runs alone on the small build.
ISOLATION_RUN := $(BUILD)/tb/small/test_isolation/results.xml
$(eval $(call sim_run,small,test_isolation))

.PHONY: isolation
isolation:
	@rm -f $(ISOLATION_RUN)
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(ISOLATION_RUN) RUN_TIMEOUT=1800
	@$(PYTHON) $(TESTS_DIR)/summary.py --known $(TESTS_DIR)/known_failures.txt --results $(BUILD)/results-isolation.txt --title isolation $(ISOLATION_RUN)

# Verilator, one model per build, run once per test module
COCOTB_LIB_DIR := $(shell $(PYTHON) -m cocotb_tools.config --lib-dir)
COCOTB_SHARE := $(shell $(PYTHON) -m cocotb_tools.config --share)
VL_GPI_USERS := $(shell $(PYTHON) -m cocotb_tools.config --libpython);$(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)
VL_PYTHON := $(shell $(PYTHON) -c 'import sys; print(sys.executable)')
# The coverage models run slower than the simulator. Until the tag pipeline takes maintenance
# ops, every maintenance test waits out its walk limit, and test_maint takes about 20 minutes.
VL_RUN_TIMEOUT ?= 1800
VL_FLAGS := --vpi --public-flat-rw --prefix Vtop -o Vtop --timescale 1ns/1ps --assert \
	--coverage-line --coverage-user --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

define verilator_build
$(BUILD)/tb-verilator/$(1)/obj/Vtop: $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.f) $(TB_TOP)
	@mkdir -p $$(@D)
	@echo "verilate $(1)"
	@cd $(RTL_DIR) && $(VERILATOR) -cc --exe -Mdir $$(@D) --top-module crl_tb_top $(VL_FLAGS) \
		-LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
		-F $(RTL_DIR)/$(call config,$(1),1) $(TB_TOP) \
		-GSETS=$(call config,$(1),2) -GMSHRS=$(call config,$(1),3) \
		$(COCOTB_SHARE)/lib/verilator/verilator.cpp > $$(@D)/verilate.log 2>&1
	@$(MAKE) --no-print-directory -s $(SUB_JOBS) -C $$(@D) -f Vtop.mk > $$(@D)/build.log 2>&1
endef
$(foreach b,$(BUILDS),$(eval $(call verilator_build,$(b))))

define verilator_run
$(BUILD)/tb-verilator/$(1)/$(2)/results.xml: $(BUILD)/tb-verilator/$(1)/obj/Vtop
	@mkdir -p $$(@D)
	@rm -f $$(@D)/measurements.json $$(@D)/coverage.yml $$(@D)/sim.rc
	@echo "run $(1) $(2) (Verilator)"
	@cd $$(@D) && $(call sim_env,$(1),$(2)) CRL_RESULTS_DIR=$$(@D) COCOTB_RESULTS_FILE=$$@ \
		PYGPI_PYTHON_BIN=$(VL_PYTHON) \
		GPI_USERS='$(VL_GPI_USERS)' \
		timeout $(VL_RUN_TIMEOUT) $$< +verilator+rand+reset+2 +verilator+seed+$(SEED) \
		+verilator+coverage+file+$$(@D)/coverage.dat > sim.log 2>&1; echo $$$$? > sim.rc
endef
$(foreach b,$(BUILDS),$(foreach r,$(sort $($(b)_MODULES) $(call BUILD_RUNS,$(b))),$(eval $(call verilator_run,$(b),$(r)))))

# The CI soak seeds run under Verilator too, so that the coverage target sees the soak's bins.
define verilator_soak_run
$(BUILD)/tb-verilator/$(1)/$(2)/results.xml: $(BUILD)/tb-verilator/$(1)/obj/Vtop
	@mkdir -p $$(@D)
	@rm -f $$(@D)/measurements.json $$(@D)/coverage.yml $$(@D)/sim.rc
	@echo "run $(1) $(2) (Verilator)"
	@cd $$(@D) && $(call sim_env,$(1),test_soak) $(3) CRL_RESULTS_DIR=$$(@D) COCOTB_RESULTS_FILE=$$@ \
		PYGPI_PYTHON_BIN=$(VL_PYTHON) \
		GPI_USERS='$(VL_GPI_USERS)' \
		timeout $(VL_RUN_TIMEOUT) $$< +verilator+rand+reset+2 +verilator+seed+$(SEED) \
		+verilator+coverage+file+$$(@D)/coverage.dat > sim.log 2>&1; echo $$$$? > sim.rc
endef
$(foreach b,$(SOAK_BUILDS),$(foreach s,$(SOAK_CI_SEEDS),$(eval $(call verilator_soak_run,$(b),soak-$(s),CRL_SOAK_SEED=$(s)))))

# Line and branch coverage of the Verilator runs, merged over every build, and the test plan's
# cover points. A failing run fails coverage too, unless it is a known failure.
COVERAGE_DIR ?= $(BUILD)/coverage
COVERAGE_EXCLUSIONS ?= $(ROOT)/dv/coverage/exclusions.txt

coverage:
	@rm -f $(VL_RUNS:results.xml=coverage.dat) $(VL_RUNS:results.xml=coverage.yml)
	@status=0; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-verilator || status=1; \
	$(PYTHON) $(ROOT)/dv/coverage/coverage.py --rtl $(RTL_DIR) --exclusions $(COVERAGE_EXCLUSIONS) \
		--known $(TESTS_DIR)/known_failures.txt --out $(COVERAGE_DIR) $(dir $(VL_RUNS)) || status=1; \
	test $$status -eq 0

# Gate-level run of a netlist of the small build from unknown values, with the platform's cell
# models and the macro models of dv/macros (not run in CI)
include $(ROOT)/syn/asap7.mk
GATE_NETLIST ?= $(BUILD)/pnr/results/asap7/crl_llc_slice/base/6_final.v
GATE_NAME ?= routed
GATE_RUN := $(BUILD)/tb/gate/$(GATE_NAME)/results.xml
GATE_TIMEOUT ?= 3600
GATE_TESTS ?= test_gate

.PHONY: gate
gate:
	@test -f $(GATE_NETLIST) || { echo "netlist $(GATE_NETLIST) is missing"; exit 1; }
	@rm -f $(GATE_RUN)
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(GATE_RUN)
	@$(PYTHON) $(TESTS_DIR)/summary.py --known $(TESTS_DIR)/known_failures.txt --results $(BUILD)/results-gate-$(GATE_NAME).txt --title "gate level ($(GATE_NAME))" $(GATE_RUN)

$(GATE_RUN):
	@mkdir -p $(@D)
	@rm -f $(@D)/measurements.json $(@D)/coverage.yml $(@D)/sim.rc
	@echo "run gate level $(GATE_NAME) $(GATE_TESTS)"
	@cd $(@D) && $(call sim_env,small,$(GATE_TESTS)) CRL_RESULTS_DIR=$(@D) COCOTB_RESULTS_FILE=$@ \
		timeout $(GATE_TIMEOUT) env $(SIM_COCOTB_CMD) $(SIM_NETLIST_OPTIONS) -DCRL_NETLIST \
		$(RTL_DIR)/crl_pkg.sv $(GATE_NETLIST) $(ASAP7_CELL_MODELS) $(wildcard $(ROOT)/dv/macros/*.v) \
		$(TB_TOP) --top crl_tb_top \
		$(call SIM_PARAM,SETS,$(call config,small,2)) $(call SIM_PARAM,MSHRS,$(call config,small,3)) \
		> sim.log 2>&1; echo $$? > sim.rc
