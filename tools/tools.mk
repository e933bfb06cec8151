# Commands of the team's synthesis, layout, simulation and equivalence tools

TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PYTHON ?= python3

# Synthesis, and its lint, which refuses latches, loops, undriven and multiply driven nets
SYNTH := gatesyn
SYNTH_LINT := $(SYNTH) lint --rules chip --no-latches

# Simulator
SIM := poppy
SIM_RUN := $(SIM) sim --timescale 1ns/1ps

# Top module of a simulator run: $(call SIM_TOP,MODULE)
SIM_TOP = --top $(1)

# cocotb on the simulator goes through cocotb's Icarus VPI library. The simulator exits 1 on
# a failed assertion but 0 on a failed cocotb test, so a run must check both its exit code
# and its results file.
COCOTB_CONFIG = $(PYTHON) -m cocotb_tools.config
COCOTB_PYTHON = $(shell $(PYTHON) -c 'import sys; print(sys.executable)')
COCOTB_GPI_USERS = $(shell $(COCOTB_CONFIG) --libpython);$(shell $(COCOTB_CONFIG) --pygpi-entry-point)
SIM_COCOTB = PYGPI_PYTHON_BIN=$(COCOTB_PYTHON) GPI_USERS='$(COCOTB_GPI_USERS)' \
	$(SIM_RUN) -vpi $(shell $(COCOTB_CONFIG) --lib-name-path vpi icarus)

# Layout runs the OpenROAD flow scripts with this executable as OPENROAD_EXE
LAYOUT_EXE = $(or $(shell command -v laypnr),$(error layout executable laypnr not found))

# Equivalence of a synthesized or routed netlist with the RTL
EQCHECK := eqcheck

# Synthesis with timing grouped by unit, reports checked and summed up:
# $(call SYNTH_RUN,out dir,top,file lists,parameters,units,sdc,libraries,dont-use patterns,reset)
SYNTH_SCRIPT := $(TOOLS_DIR)/synth.tcl
SYNTH_SUMMARY := $(PYTHON) $(TOOLS_DIR)/synth_summary.py
SYNTH_THREADS ?= $(shell nproc)
SYNTH_TIMEOUT ?= 3600

# Modules whose borders stay in the netlist, so that timing paths show the units they cross
SYNTH_KEEP ?=

# Build effort and buffer trees of a run, as key=value words of the synthesis script
SYNTH_OPTIONS ?=

# The regulator is built at high effort with buffer trees from eight loads. At the default the
# timing report moved by up to 200 ps between builds of RTL that differed in a few gates, most
# of it on high fan-out nets that were left to layout.
MBR_SYNTH_OPTIONS := effort=high pin_trees=8

define SYNTH_RUN
	mkdir -p $(1)
	rm -f $(1)/synth_*.rpt $(1)/synth_*.txt $(1)/$(2).v
	timeout $(SYNTH_TIMEOUT) $(SYNTH) $(SYNTH_SCRIPT) top=$(2) out=$(abspath $(1)) netlist=$(2).v \
	  $(foreach list,$(3),list=$(abspath $(list))) \
	  $(foreach parameter,$(4),param=$(parameter)) $(foreach unit,$(5),unit=$(unit)) \
	  sdc=$(abspath $(6)) $(foreach lib,$(7),lib=$(lib)) 'dont_use=$(8)' reset=$(9) \
	  $(foreach module,$(SYNTH_KEEP),keep=$(module)) threads=$(SYNTH_THREADS) stages=$(abspath $(1))/stages \
	  $(SYNTH_OPTIONS) \
	  > $(1)/synth.log 2>&1 \
	  || { tail -n 30 $(1)/synth.log; echo "synthesis failed, log in $(1)/synth.log"; exit 1; }
	$(SYNTH_SUMMARY) $(1) $(1)/synth.log
endef
