# Unit test of the maintenance engine and its registers, on the simulator
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/sim.mk

BUILD ?= $(ROOT)/build/unit/maint
SEED ?= 1
SUMMARY := ^[0-9]+ passed, [0-9]+ failed$$

RTL_DIR ?= $(ROOT)/rtl
RTL_FILES := \
	$(RTL_DIR)/crl_pkg.sv \
	$(RTL_DIR)/crl_regs_pkg.sv \
	$(RTL_DIR)/crl_regs_config.sv \
	$(RTL_DIR)/crl_regs_status.sv \
	$(RTL_DIR)/crl_regs.sv \
	$(RTL_DIR)/crl_maint.sv
TB_FILES := $(CURDIR)/tb_maint.sv

# Builds: name, sets, rounds of the random tests
RUNS := small:32:6 layout:256:2

.PHONY: test build clean

# The simulator compiles at each run, so there is nothing to build ahead
build:
	@mkdir -p $(BUILD)

# Every build runs, and the summary adds them up
test:
	@mkdir -p $(BUILD)
	@status=0; passed=0; failed=0; \
	for run in $(RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; sets=$${rest%%:*}; rounds=$${rest#*:}; \
	  log=$(BUILD)/$$name.log; \
	  (cd $(BUILD) && $(SIM_RUN) $(RTL_FILES) $(TB_FILES) --top tb_maint --seed $(SEED) \
	    $(call SIM_PARAM,SETS,$$sets) +rounds=$$rounds) > $$log 2>&1 || status=1; \
	  grep -E '^(PASS|FAIL|ERROR)|commands completed' $$log | sed "s/^/$$name: /"; \
	  line=$$(grep -E '$(SUMMARY)' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "$$name: simulation ended without a summary, log in $$log"; tail -n 20 $$log; \
	    failed=$$((failed + 1)); status=1; continue; \
	  fi; \
	  passed=$$((passed + $$(echo "$$line" | cut -d' ' -f1))); \
	  failed=$$((failed + $$(echo "$$line" | cut -d' ' -f3))); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$status -eq 0 ] && [ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD)
