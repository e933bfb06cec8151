# Layout with OpenROAD-flow-scripts and laypnr, and equivalence of the routed netlist with
# the RTL, for the slice at the layout size and for the regulator

FLOW_HOME ?= /opt/orfs/flow
PNR_CORES ?= 4
PNR_TIMEOUT ?= 7200

# A block's layout targets share one recipe, and a target-specific LAYOUT names the prefix
# of the block's variables: _DESIGN, _CONFIG, _NETLIST, _SDC and _DIR.
PNR_DESIGN := $(TOP)
PNR_CONFIG := $(abspath syn/config.mk)
PNR_NETLIST := $(abspath $(SYN_DIR)/small/$(TOP).v)
PNR_SDC := $(SYNTH_SDC)
PNR_DIR := $(abspath $(BUILD_DIR)/pnr)

MBR_PNR_DESIGN := $(MBR_TOP)
MBR_PNR_CONFIG := $(abspath syn/mbr_config.mk)
MBR_PNR_NETLIST := $(abspath $(MBR_SYN_DIR)/$(MBR_TOP).v)
MBR_PNR_SDC := $(MBR_SDC)
MBR_PNR_DIR := $(abspath $(BUILD_DIR)/pnr-mbr)

pnr_results = $($(1)_DIR)/results/asap7/$($(1)_DESIGN)/base
pnr_reports = $($(1)_DIR)/reports/asap7/$($(1)_DESIGN)/base
PNR_RESULTS := $(call pnr_results,PNR)
PNR_REPORTS := $(call pnr_reports,PNR)
MBR_PNR_RESULTS := $(call pnr_results,MBR_PNR)
MBR_PNR_REPORTS := $(call pnr_reports,MBR_PNR)

pnr pnr-table: LAYOUT := PNR
pnr-mbr pnr-table-mbr: LAYOUT := MBR_PNR
pnr: synth-small
pnr-mbr: synth-mbr

# The netlist and SDC stand in the flow's synthesis results beforehand, and -o keeps the
# flow from running its own synthesis over them.
.PHONY: pnr pnr-mbr pnr-table pnr-table-mbr
pnr pnr-mbr:
	rm -rf $($(LAYOUT)_DIR)
	mkdir -p $(call pnr_results,$(LAYOUT))
	cp $($(LAYOUT)_NETLIST) $(call pnr_results,$(LAYOUT))/1_2_yosys.v
	cp $($(LAYOUT)_SDC) $(call pnr_results,$(LAYOUT))/1_2_yosys.sdc
	cd $($(LAYOUT)_DIR) || exit 1; start=$$(date +%s); \
	  timeout $(PNR_TIMEOUT) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$($(LAYOUT)_CONFIG) \
	    WORK_HOME=$($(LAYOUT)_DIR) FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) \
	    SYNTH_NETLIST_FILES=$($(LAYOUT)_NETLIST) \
	    -o $(call pnr_results,$(LAYOUT))/1_2_yosys.v -o $(call pnr_results,$(LAYOUT))/1_2_yosys.sdc \
	    finish > flow.log 2>&1; \
	  status=$$?; echo "layout run time $$(( $$(date +%s) - start )) s, exit $$status" | tee run_time.txt; \
	  test $$status -eq 0 || { tail -n 40 flow.log; echo "layout failed, log in $($(LAYOUT)_DIR)/flow.log"; exit 1; }
	$(PYTHON) syn/pnr_table.py $(call pnr_reports,$(LAYOUT)) > $($(LAYOUT)_DIR)/pnr_table.txt 2>&1; \
	  status=$$?; cat $($(LAYOUT)_DIR)/pnr_table.txt; exit $$status

# The table of an earlier run
pnr-table pnr-table-mbr:
	$(PYTHON) syn/pnr_table.py $(call pnr_reports,$(LAYOUT))

# Equivalence of the routed netlist with the RTL, macros compared at their pins. The checker
# refuses paths through links and inputs in its own folder, so it runs in the block's _DIR
# with its inputs copied one folder below. A block's _STAGES are the stages of the synthesis
# run whose netlist went into the layout, and its _REFERENCE the file lists and parameters of
# the RTL.
EQUIV_DESIGN := $(TOP)
EQUIV_DIR := $(abspath $(BUILD_DIR)/equivalence)
EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQUIV_STAGES := $(SYN_DIR)/small/stages
EQUIV_REFERENCE := -F $(abspath rtl/crl_default.f) -F $(abspath rtl/crl_ram_macros.f) -G SETS=256 -G MSHRS=16

MBR_EQUIV_DESIGN := $(MBR_TOP)
MBR_EQUIV_DIR := $(abspath $(BUILD_DIR)/equivalence-mbr)
MBR_EQUIV_NETLIST ?= $(MBR_PNR_RESULTS)/6_final.v
MBR_EQUIV_STAGES := $(MBR_SYN_DIR)/stages
MBR_EQUIV_REFERENCE := -F $(abspath $(MBR_LIST)) -F $(abspath rtl/crl_ram_macros.f)

EQUIV_BUDGET ?= 3600
EQUIV_THREADS ?= 4
EQUIV_LIBS := $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),'$(lib)')
comma := ,

equivalence: CHECK := EQUIV
equivalence-mbr: CHECK := MBR_EQUIV

.PHONY: equivalence equivalence-mbr
equivalence equivalence-mbr:
	test -f $($(CHECK)_NETLIST) || { echo "no netlist $($(CHECK)_NETLIST), run the layout first"; exit 1; }
	test -d $($(CHECK)_STAGES) || { echo "no synthesis stages in $($(CHECK)_STAGES), run the synthesis first"; exit 1; }
	rm -rf $($(CHECK)_DIR)
	mkdir -p $($(CHECK)_DIR)/in
	cp $($(CHECK)_NETLIST) $($(CHECK)_DIR)/in/net.v
	cp -r $($(CHECK)_STAGES) $($(CHECK)_DIR)/in/stages
	$(SYNTH) ref --top $($(CHECK)_DESIGN) $(ASAP7_MACRO_LIBS:%=--lib %) $($(CHECK)_REFERENCE) \
	  -o $($(CHECK)_DIR)/in/ref.v --findings $($(CHECK)_DIR)/in/findings.txt > $($(CHECK)_DIR)/ref.log 2>&1 \
	  || { tail -n 20 $($(CHECK)_DIR)/ref.log; echo "reference failed"; exit 1; }
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$($(CHECK)_DESIGN)'"; \
	  echo "verilog_design2_top: '$($(CHECK)_DESIGN)'"; \
	  echo "liberty_files: [$(subst ' ','$(comma) ',$(EQUIV_LIBS))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: $(EQUIV_BUDGET)"; \
	  echo "threads: $(EQUIV_THREADS)"; } > $($(CHECK)_DIR)/job.yaml
	cd $($(CHECK)_DIR) || exit 1; start=$$(date +%s); \
	  timeout $$(( $(EQUIV_BUDGET) + 300 )) $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; tail -n 5 eqcheck.log; \
	  echo "equivalence exit $$status (0 is a proof), $$(( $$(date +%s) - start )) s" | tee result.txt; \
	  test $$status -eq 0
