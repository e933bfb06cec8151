# MSHR file unit testbench
#
#   make test                 every case, both builds, in Verilator
#   make test-sim             the same cases on the simulator
#   make run CASE=random      one case
#   make cov                  line and branch coverage of the last runs

ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/sim.mk

BUILD_DIR ?= $(ROOT)/build/unit/mshr
VERILATOR ?= verilator
JOBS ?= 2

RTL_DIR ?= $(ROOT)/rtl
RTL := $(RTL_DIR)/crl_pkg.sv \
	$(RTL_DIR)/crl_ram_1r1w.sv \
	$(RTL_DIR)/crl_mshr_quota.sv \
	$(RTL_DIR)/crl_mshr_ar_queue.sv \
	$(RTL_DIR)/crl_fill_slots.sv \
	$(RTL_DIR)/crl_mshr_file.sv
TB := tb_mshr_file.sv

VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -j $(JOBS) --top-module tb_mshr_file
COV_FLAGS := --coverage-line --coverage-toggle --coverage-underscore

# Builds: full size and the layout size
FULL_PARAMS := -GSETS=2048 -GMSHRS=48
SMALL_PARAMS := -GSETS=256 -GMSHRS=16

# Cases: name, build, plusargs
CASES := \
	smoke:full:+cycles=400+p_cmd=30+p_error=0 \
	random:full:+cycles=30000 \
	random_small:small:+cycles=30000+seed=7 \
	window:full:+cycles=20000+lat_min=0+lat_max=3+chase=1+p_merge=80+p_cmd=90+check_window=1+seed=3 \
	window_small:small:+cycles=20000+lat_min=0+lat_max=6+chase=1+p_merge=70+p_cmd=90+check_window=1+seed=11 \
	errors:full:+cycles=20000+p_error=40+p_write=60+seed=5 \
	backpressure:full:+cycles=20000+p_ready=20+p_ar_ready=30+lat_max=10+seed=9 \
	late_marker:full:+cycles=20000+marker_max=200+lat_max=20+seed=13 \
	reserve:full:+cycles=30000+use_reserve=1+parts_used=8+lat_min=40+lat_max=120+p_cmd=95+seed=17 \
	reserve_small:small:+cycles=30000+use_reserve=1+parts_used=6+lat_min=20+lat_max=80+p_cmd=95+seed=19 \
	prefetch:full:+cycles=20000+p_prefetch=70+p_merge=30+lat_min=30+lat_max=90+seed=23

.PHONY: test test-sim run cov clean build

build: $(BUILD_DIR)/full/Vtb_mshr_file $(BUILD_DIR)/small/Vtb_mshr_file

$(BUILD_DIR)/full/Vtb_mshr_file: $(RTL) $(TB)
	@mkdir -p $(BUILD_DIR)/full
	$(VERILATOR) $(VFLAGS) $(COV_FLAGS) $(FULL_PARAMS) -Mdir $(BUILD_DIR)/full $(RTL) $(TB) \
		> $(BUILD_DIR)/full/build.log 2>&1 || (tail -40 $(BUILD_DIR)/full/build.log; exit 1)

$(BUILD_DIR)/small/Vtb_mshr_file: $(RTL) $(TB)
	@mkdir -p $(BUILD_DIR)/small
	$(VERILATOR) $(VFLAGS) $(COV_FLAGS) $(SMALL_PARAMS) -Mdir $(BUILD_DIR)/small $(RTL) $(TB) \
		> $(BUILD_DIR)/small/build.log 2>&1 || (tail -40 $(BUILD_DIR)/small/build.log; exit 1)

# A case passes only when the simulator exits 0 and the testbench printed its pass line
test: build
	@pass=0; fail=0; \
	for c in $(CASES); do \
		name=$${c%%:*}; rest=$${c#*:}; build=$${rest%%:*}; args=$$(echo $${rest#*:} | sed 's/+/ +/g'); \
		log=$(BUILD_DIR)/$$name.log; \
		if (cd $(BUILD_DIR)/$$build && ./Vtb_mshr_file $$args +verilator+coverage+file+$(BUILD_DIR)/$$name.dat) \
			> $$log 2>&1 && grep -q '^TEST PASSED' $$log; then \
			pass=$$((pass + 1)); echo "PASS $$name"; \
		else \
			fail=$$((fail + 1)); echo "FAIL $$name (log $$log)"; grep -m 5 -E 'ERROR|Assertion|%Error' $$log; \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Same cases on the simulator, which also checks the assertions in four-state values
test-sim:
	@mkdir -p $(BUILD_DIR)/sim
	@printf '%s\n' $(RTL) $(abspath $(TB)) > $(BUILD_DIR)/sim/files.f
	@pass=0; fail=0; \
	for c in $(CASES); do \
		name=$${c%%:*}; rest=$${c#*:}; build=$${rest%%:*}; args=$$(echo $${rest#*:} | sed 's/+/ +/g'); \
		if [ $$build = full ]; then sets=2048; mshrs=48; else sets=256; mshrs=16; fi; \
		log=$(BUILD_DIR)/sim/$$name.log; \
		if (cd $(BUILD_DIR)/sim && timeout 600 $(SIM_RUN) $(call SIM_FILE_LIST,files.f) --top tb_mshr_file \
			$(call SIM_PARAM,SETS,$$sets) $(call SIM_PARAM,MSHRS,$$mshrs) $$args) > $$log 2>&1 \
			&& grep -q '^TEST PASSED' $$log; then \
			pass=$$((pass + 1)); echo "PASS $$name"; \
		else \
			fail=$$((fail + 1)); echo "FAIL $$name (log $$log)"; grep -m 5 -E 'ERROR|rror' $$log; \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

run: build
	@for c in $(CASES); do \
		name=$${c%%:*}; rest=$${c#*:}; build=$${rest%%:*}; args=$$(echo $${rest#*:} | sed 's/+/ +/g'); \
		if [ "$$name" = "$(CASE)" ]; then \
			cd $(BUILD_DIR)/$$build && ./Vtb_mshr_file $$args $(ARGS); exit $$?; \
		fi; \
	done; echo "no case $(CASE)"; exit 1

cov:
	verilator_coverage --annotate $(BUILD_DIR)/annotated --annotate-min 1 $(BUILD_DIR)/*.dat \
		| tail -3

clean:
	rm -rf $(BUILD_DIR)
