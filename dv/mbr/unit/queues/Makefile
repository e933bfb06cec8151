# Read and write queue unit testbench
#
#   make test                 every case on the simulator
#   make test-verilator       the same cases in Verilator
#   make run CASE=write       one case on the simulator

ROOT := $(abspath ../../../..)
include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/sim.mk

BUILD_DIR ?= $(ROOT)/build/mbr-unit-queues
VERILATOR ?= verilator
JOBS ?= 2

RTL := $(ROOT)/rtl/mbr/crl_mbr_pkg.sv \
	$(ROOT)/rtl/crl_ram_1r1w.sv \
	$(ROOT)/rtl/mbr/crl_mbr_read_queues.sv \
	$(ROOT)/rtl/mbr/crl_mbr_write_queues.sv
TB := $(abspath tb_mbr_queues.sv)
TOP := tb_mbr_queues

# Cases: name, build, plusargs. Builds: write flag, partitions, depth, ID width.
BUILDS := read:0:16:4:10 write:1:16:4:10 read_small:0:2:2:1 write_small:1:2:2:1
CASES := \
	read:read:+cycles=20000 \
	read_full:read:+cycles=20000+p_valid=95+p_grant=30+parts_used=3+seed=3 \
	read_ids:read:+cycles=20000+ids_used=2+p_block=0+p_busy=0+p_ready=100+seed=5 \
	read_small:read_small:+cycles=20000+ids_used=2+p_valid=80+seed=7 \
	write:write:+cycles=20000 \
	write_full:write:+cycles=20000+p_valid=95+p_grant=30+parts_used=3+seed=11 \
	write_bursts:write:+cycles=20000+p_burst=40+len_max=6+p_wvalid=50+seed=13 \
	write_stream:write:+cycles=20000+p_valid=40+p_wvalid=95+p_grant=95+p_burst=40+seed=23 \
	write_ids:write:+cycles=20000+ids_used=2+p_block=0+p_busy=0+p_ready=100+p_wvalid=95+seed=17 \
	write_small:write_small:+cycles=20000+ids_used=2+p_valid=80+seed=19 \
	write_early:write:+cycles=200+script=1+p_grant=100+p_block=0+p_busy=0+p_ready=100+ids_used=64

build_params = $(word 2,$(subst :, ,$(1))) $(word 3,$(subst :, ,$(1))) \
	$(word 4,$(subst :, ,$(1))) $(word 5,$(subst :, ,$(1)))

.PHONY: test test-verilator run clean

# A case passes only when the simulator exits 0 and the testbench printed its pass line
define RUN_CASES
	@mkdir -p $(BUILD_DIR)/$(1)
	@pass=0; fail=0; \
	for c in $(CASES); do \
		name=$${c%%:*}; rest=$${c#*:}; build=$${rest%%:*}; args=$$(echo $${rest#*:} | sed 's/+/ +/g'); \
		params=""; for b in $(BUILDS); do \
			if [ "$${b%%:*}" = "$$build" ]; then params=$$(echo $$b | cut -d: -f2-); fi; done; \
		set -- $$(echo $$params | tr ':' ' '); \
		log=$(BUILD_DIR)/$(1)/$$name.log; \
		if $(2) > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then \
			pass=$$((pass + 1)); echo "PASS $$name"; \
		else \
			fail=$$((fail + 1)); echo "FAIL $$name (log $$log)"; grep -m 5 -E 'ERROR|rror|ssert' $$log; \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
endef

SIM_CASE = (cd $(BUILD_DIR)/sim && timeout 600 $(SIM_RUN) $(RTL) $(TB) $(call SIM_TOP,$(TOP)) \
	$(call SIM_PARAM,WRITE,$$1) $(call SIM_PARAM,PARTS,$$2) $(call SIM_PARAM,DEPTH,$$3) \
	$(call SIM_PARAM,ID_W,$$4) $$args)

VERILATOR_CASE = (mkdir -p $(BUILD_DIR)/verilator/$$build && cd $(BUILD_DIR)/verilator/$$build && \
	{ [ -x obj/V$(TOP) ] || $(VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style \
		-j $(JOBS) --top-module $(TOP) -GWRITE=$$1 -GPARTS=$$2 -GDEPTH=$$3 -GID_W=$$4 \
		-Mdir obj $(RTL) $(TB) > build.log 2>&1; } && obj/V$(TOP) $$args)

test:
	$(call RUN_CASES,sim,$(SIM_CASE))

test-verilator:
	rm -rf $(BUILD_DIR)/verilator
	$(call RUN_CASES,verilator,$(VERILATOR_CASE))

run:
	@mkdir -p $(BUILD_DIR)/sim
	@for c in $(CASES); do \
		name=$${c%%:*}; rest=$${c#*:}; build=$${rest%%:*}; args=$$(echo $${rest#*:} | sed 's/+/ +/g'); \
		if [ "$$name" = "$(CASE)" ]; then \
			params=""; for b in $(BUILDS); do \
				if [ "$${b%%:*}" = "$$build" ]; then params=$$(echo $$b | cut -d: -f2-); fi; done; \
			set -- $$(echo $$params | tr ':' ' '); \
			$(SIM_CASE) $(ARGS); exit $$?; \
		fi; \
	done; echo "no case $(CASE)"; exit 1

clean:
	rm -rf $(BUILD_DIR)
