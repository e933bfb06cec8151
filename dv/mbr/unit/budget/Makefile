# Unit test of the regulator budgets, on the simulator
ROOT := $(abspath ../../../..)
include $(ROOT)/tools/tools.mk

BUILD ?= $(ROOT)/build/mbr-unit-budget
SEED ?= 1
ROUNDS ?= 60
SUMMARY := ^[0-9]+ passed, [0-9]+ failed$$

RTL_DIR ?= $(ROOT)/rtl/mbr
RTL_FILES := \
	$(RTL_DIR)/crl_mbr_pkg.sv \
	$(RTL_DIR)/crl_mbr_budget.sv
TB_FILES := $(CURDIR)/tb_mbr_budget.sv

.PHONY: test clean

test:
	@mkdir -p $(BUILD)
	@log=$(BUILD)/run.log; \
	(cd $(BUILD) && $(SIM_RUN) $(RTL_FILES) $(TB_FILES) $(call SIM_TOP,tb_mbr_budget) \
	  --seed $(SEED) +rounds=$(ROUNDS)) > $$log 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL|ERROR)|checked' $$log; \
	summary=$$(grep -E '$(SUMMARY)' $$log | tail -n 1); \
	if [ -z "$$summary" ]; then \
	  echo "simulation ended without a summary (exit $$status), log in $$log"; tail -n 20 $$log; \
	  echo "0 passed, 1 failed"; exit 1; \
	fi; \
	echo "$$summary"; \
	[ $$status -eq 0 ] && echo "$$summary" | grep -q ', 0 failed$$'

clean:
	rm -rf $(BUILD)
