# Layout of the layout-size netlist with OpenROAD-flow-scripts and laypnr

FLOW_HOME ?= /opt/orfs/flow
PNR_CORES ?= 4
PNR_TIMEOUT ?= 7200
PNR_CONFIG := $(abspath syn/config.mk)
PNR_DIR := $(abspath $(BUILD_DIR)/pnr)
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(TOP)/base
PNR_REPORTS := $(PNR_DIR)/reports/asap7/$(TOP)/base
PNR_NETLIST := $(abspath $(SYN_DIR)/small/$(TOP).v)

# The netlist and SDC stand in the flow's synthesis results beforehand, and -o keeps the
# flow from running its own synthesis over them.
.PHONY: pnr pnr-table
pnr: synth-small
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_DIR) && start=$$(date +%s) && \
	  timeout $(PNR_TIMEOUT) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	    WORK_HOME=$(PNR_DIR) FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) \
	    SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	    -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish > flow.log 2>&1; \
	  status=$$?; echo "layout run time $$(( $$(date +%s) - start )) s, exit $$status" | tee run_time.txt; \
	  test $$status -eq 0 || { tail -n 40 flow.log; echo "layout failed, log in $(PNR_DIR)/flow.log"; exit 1; }
	$(PYTHON) syn/pnr_table.py $(PNR_REPORTS) > $(PNR_DIR)/pnr_table.txt 2>&1; \
	  status=$$?; cat $(PNR_DIR)/pnr_table.txt; exit $$status

# The table of an earlier run
pnr-table:
	$(PYTHON) syn/pnr_table.py $(PNR_REPORTS)

# Equivalence of the routed netlist with the RTL, macros compared at their pins. The checker
# refuses paths through links and inputs in its own folder, so it runs in EQUIV_DIR with its
# inputs copied one folder below.
EQUIV_DIR := $(abspath $(BUILD_DIR)/equivalence)
EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQUIV_BUDGET ?= 3600
EQUIV_THREADS ?= 4
EQUIV_LIBS := $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),'$(lib)')
comma := ,

.PHONY: equivalence
equivalence:
	test -f $(EQUIV_NETLIST) || { echo "no routed netlist $(EQUIV_NETLIST), run make pnr first"; exit 1; }
	test -d $(SYN_DIR)/small/stages || { echo "no synthesis stages in $(SYN_DIR)/small, run make synth-small"; exit 1; }
	rm -rf $(EQUIV_DIR)
	mkdir -p $(EQUIV_DIR)/in
	cp $(EQUIV_NETLIST) $(EQUIV_DIR)/in/net.v
	cp -r $(SYN_DIR)/small/stages $(EQUIV_DIR)/in/stages
	$(SYNTH) ref --top $(TOP) $(ASAP7_MACRO_LIBS:%=--lib %) -F $(abspath rtl/crl_default.f) \
	  -F $(abspath rtl/crl_ram_macros.f) -G SETS=256 -G MSHRS=16 -o $(EQUIV_DIR)/in/ref.v \
	  --findings $(EQUIV_DIR)/in/findings.txt > $(EQUIV_DIR)/ref.log 2>&1 \
	  || { tail -n 20 $(EQUIV_DIR)/ref.log; echo "reference failed"; exit 1; }
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: [$(subst ' ','$(comma) ',$(EQUIV_LIBS))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: $(EQUIV_BUDGET)"; \
	  echo "threads: $(EQUIV_THREADS)"; } > $(EQUIV_DIR)/job.yaml
	cd $(EQUIV_DIR) && timeout $$(( $(EQUIV_BUDGET) + 300 )) $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; tail -n 5 eqcheck.log; echo "equivalence exit $$status (0 is a proof)" | tee result.txt; \
	  test $$status -eq 0
