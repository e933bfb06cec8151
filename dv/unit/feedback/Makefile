# Unit test of the prefetch feedback unit (Verilator)
REPO_ROOT ?= $(abspath ../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/unit/feedback
SEED ?= 1
VFLAGS ?= --build-jobs 2 -CFLAGS -O1

RTL_DIR ?= $(REPO_ROOT)/rtl
RTL_FILES := \
	$(RTL_DIR)/crl_pkg.sv \
	$(RTL_DIR)/crl_feedback.sv

TB_FILES := tb_feedback.sv
SIM := $(BUILD_DIR)/Vtb_feedback
SUMMARY := ^[0-9]+ passed, [0-9]+ failed$$

.PHONY: test build clean

test: build
	@$(SIM) +verilator+seed+$(SEED) > $(BUILD_DIR)/run.log 2>&1; status=$$?; \
	grep -v -E '$(SUMMARY)' $(BUILD_DIR)/run.log; \
	summary=$$(grep -E '$(SUMMARY)' $(BUILD_DIR)/run.log | tail -n 1); \
	if [ -z "$$summary" ]; then \
	  echo "simulation ended without a summary (exit $$status)"; \
	  echo "0 passed, 1 failed"; exit 1; \
	fi; \
	echo "$$summary"; \
	[ $$status -eq 0 ] && echo "$$summary" | grep -q ', 0 failed$$'

build: $(SIM)

$(SIM): $(RTL_FILES) $(TB_FILES)
	mkdir -p $(BUILD_DIR)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(VFLAGS) \
		--top-module tb_feedback -Mdir $(BUILD_DIR) -o Vtb_feedback \
		$(RTL_FILES) $(TB_FILES) > $(BUILD_DIR)/build.log 2>&1 \
		|| { cat $(BUILD_DIR)/build.log; exit 1; }

clean:
	rm -rf $(BUILD_DIR)
