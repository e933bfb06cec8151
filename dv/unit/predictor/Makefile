# Unit test of the insertion predictor (Verilator)
REPO_ROOT ?= $(abspath ../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/unit/predictor
SEED ?= 1
VFLAGS ?= --build-jobs 2 -CFLAGS -O1
ASSERT ?= --assert

RTL_DIR ?= $(REPO_ROOT)/rtl
RTL_FILES := \
	$(RTL_DIR)/crl_pkg.sv \
	$(RTL_DIR)/crl_ram_1r1w.sv \
	$(RTL_DIR)/crl_predictor.sv

TB_FILES := tb_predictor.sv
SIM := $(BUILD_DIR)/Vtb_predictor
SUMMARY := ^[0-9]+ passed, [0-9]+ failed$$

# Unknown RAM data and the RAM contents before the first walk are random
XFLAGS := --x-assign unique --x-initial unique
RUN_FLAGS := +verilator+seed+$(SEED) +verilator+rand+reset+2

.PHONY: test build clean

test: build
	@$(SIM) $(RUN_FLAGS) > $(BUILD_DIR)/run.log 2>&1; status=$$?; \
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
	verilator --binary --timing $(ASSERT) $(XFLAGS) -Wno-fatal -Wno-lint -Wno-style $(VFLAGS) \
		--top-module tb_predictor -Mdir $(BUILD_DIR) -o Vtb_predictor \
		$(RTL_FILES) $(TB_FILES) > $(BUILD_DIR)/build.log 2>&1 \
		|| { cat $(BUILD_DIR)/build.log; exit 1; }

clean:
	rm -rf $(BUILD_DIR)
