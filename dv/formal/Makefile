# Formal proofs of the MSHR file, the read tracker and the bandwidth regulator, and their
# properties in simulation

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(ROOT)/tools/tools.mk
ifndef SIM_FILE_LIST
include $(ROOT)/tools/sim.mk
endif

BUILD_DIR ?= $(ROOT)/build/formal
RTL_DIR ?= $(ROOT)/rtl
FORMAL_DIR := $(ROOT)/dv/formal
SBY ?= sby
PROVE_TIMEOUT ?= 900
SIM_TIMEOUT ?= 300
JOBS ?= $(shell nproc)
SUB_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))

# Proofs: sby file and task
PROOFS := \
	crl_mshr_file:control \
	crl_mshr_file:delivery_low \
	crl_mshr_file:delivery_high \
	crl_read_tracker:order \
	crl_read_tracker:bound \
	crl_read_tracker:state \
	crl_mbr:order_read \
	crl_mbr:order_write \
	crl_mbr:once_read \
	crl_mbr:once_write \
	crl_mbr:budget

# Simulation runs: bench, seed, cycles
SIM_CASES := \
	mshr_file:1:6000 \
	mshr_file:2:6000 \
	read_tracker:1:6000 \
	read_tracker:2:6000 \
	mbr:1:5000 \
	mbr:2:5000

mshr_file_TOP := tb_crl_mshr_file_formal
mshr_file_FILES := crl_pkg.sv crl_ram_1r1w.sv crl_mshr_quota.sv crl_mshr_ar_queue.sv \
	crl_fill_slots.sv crl_mshr_file.sv
mshr_file_BENCH := crl_mshr_file_formal.sv tb_crl_mshr_file_formal.sv
read_tracker_TOP := tb_crl_read_tracker_formal
read_tracker_FILES := crl_pkg.sv crl_read_tracker.sv
read_tracker_BENCH := crl_read_tracker_formal.sv tb_crl_read_tracker_formal.sv
mbr_TOP := tb_crl_mbr_formal
mbr_FILES := mbr/crl_mbr_pkg.sv crl_ram_1r1w.sv mbr/crl_mbr_slice.sv mbr/crl_mbr_error_slot.sv \
	mbr/crl_mbr_read_queues.sv mbr/crl_mbr_write_queues.sv mbr/crl_mbr_budget.sv \
	mbr/crl_mbr_arbiter.sv mbr/crl_mbr_downstream.sv mbr/crl_mbr_regs.sv mbr/crl_mbr.sv
mbr_BENCH := crl_mbr_formal.sv tb_crl_mbr_formal.sv

PROOF_RESULTS := $(foreach p,$(PROOFS),$(BUILD_DIR)/$(subst :,_,$(p)).result)

.PHONY: prove sim proofs clean

# Every proof runs even after a failure, and the summary fails if any did
prove:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(PROOF_RESULTS)
	-@$(MAKE) --no-print-directory -k $(SUB_JOBS) -f $(firstword $(MAKEFILE_LIST)) proofs
	@pass=0; fail=0; \
	for p in $(PROOFS); do \
		result=$(BUILD_DIR)/$$(echo $$p | tr : _).result; \
		if [ -f $$result ] && grep -q '^PASS' $$result; then \
			pass=$$((pass + 1)); echo "PASS $$p"; \
		else \
			fail=$$((fail + 1)); echo "FAIL $$p ($$(cat $$result 2>/dev/null || echo no result))"; \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

proofs: $(PROOF_RESULTS)

# The sby file is copied with its sources pointed at RTL_DIR, so that a changed copy of the
# RTL can be proved without touching the repository.
$(BUILD_DIR)/%.result: FORCE
	@name=$*; sby_name=$${name%%_*}; \
	case $$name in crl_mshr_file_*) sby_name=crl_mshr_file;; crl_read_tracker_*) sby_name=crl_read_tracker;; \
		crl_mbr_*) sby_name=crl_mbr;; esac; \
	task=$${name#$${sby_name}_}; \
	work=$(BUILD_DIR)/$$name; \
	sed -e 's#^\.\./\.\./rtl/#$(RTL_DIR)/#' -e 's#^\(crl_[a-z_]*_formal\.sv\)$$#$(FORMAL_DIR)/\1#' \
		$(FORMAL_DIR)/$$sby_name.sby > $(BUILD_DIR)/$$name.sby; \
	start=$$(date +%s); \
	timeout $(PROVE_TIMEOUT) $(SBY) -f $(BUILD_DIR)/$$name.sby -d $$work $$task > $(BUILD_DIR)/$$name.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	mode=$$(sed -n -e 's/^mode //p' -e "s/^$$task: mode //p" $(BUILD_DIR)/$$name.sby | tail -n 1); \
	depth=$$(sed -n -e 's/^depth //p' -e "s/^$$task: depth //p" $(BUILD_DIR)/$$name.sby | tail -n 1); \
	if [ -n "$$depth" ]; then mode="$$mode depth $$depth"; fi; \
	engine=$$(grep -o 'engine_0 ([^)]*)' $(BUILD_DIR)/$$name.log | head -n 1 | sed 's/engine_0 //'); \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(BUILD_DIR)/$$name.log; then \
		echo "PASS $$mode $$engine in $${seconds}s" > $@; \
	elif [ $$status -eq 124 ]; then \
		echo "TIMEOUT after $${seconds}s" > $@; \
	else \
		echo "$$(grep -o 'DONE ([A-Z]*' $(BUILD_DIR)/$$name.log | tr -d '(' | tail -n 1) exit $$status, log $(BUILD_DIR)/$$name.log" > $@; \
		grep -E 'failed assertion|Assert failed' $(BUILD_DIR)/$$name.log | head -n 5 >> $@; \
	fi

FORCE:

# A run passes only when the simulator exits 0 and the testbench printed its pass line
sim:
	@mkdir -p $(BUILD_DIR)/sim
	@pass=0; fail=0; \
	for c in $(SIM_CASES); do \
		bench=$${c%%:*}; rest=$${c#*:}; seed=$${rest%%:*}; cycles=$${rest#*:}; \
		case $$bench in \
			mshr_file) top=$(mshr_file_TOP); rtl="$(mshr_file_FILES)"; tb="$(mshr_file_BENCH)";; \
			read_tracker) top=$(read_tracker_TOP); rtl="$(read_tracker_FILES)"; tb="$(read_tracker_BENCH)";; \
			mbr) top=$(mbr_TOP); rtl="$(mbr_FILES)"; tb="$(mbr_BENCH)";; \
		esac; \
		list=$(BUILD_DIR)/sim/$$bench.f; \
		rm -f $$list; \
		for f in $$rtl; do echo $(RTL_DIR)/$$f >> $$list; done; \
		for f in $$tb; do echo $(FORMAL_DIR)/$$f >> $$list; done; \
		log=$(BUILD_DIR)/sim/$$bench-$$seed.log; \
		if (cd $(BUILD_DIR)/sim && timeout $(SIM_TIMEOUT) $(SIM_RUN) $(call SIM_FILE_LIST,$$list) \
			$(call SIM_TOP,$$top) +seed=$$seed +cycles=$$cycles) > $$log 2>&1 \
			&& grep -q '^TEST PASSED' $$log; then \
			pass=$$((pass + 1)); echo "PASS $$bench seed $$seed"; \
		else \
			fail=$$((fail + 1)); echo "FAIL $$bench seed $$seed (log $$log)"; \
			grep -m 5 -iE 'error|assert|fail' $$log; \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

clean:
	rm -rf $(BUILD_DIR)
