# Corrie-LLC slice checks

include tools/tools.mk
include syn/asap7.mk

TOP := crl_llc_slice
BUILDS := default lean
BUILD_DIR := build

VERILATOR ?= verilator
SLANG ?= slang
LINT_WAIVERS := rtl/lint/verilator.vlt

# Unit testbenches are those whose makefile has a test target
UNIT_BENCHES := $(patsubst %/Makefile,%,$(shell grep -l '^test[[:space:]]*:' dv/unit/*/Makefile dv/mbr/unit/*/Makefile 2>/dev/null))

LINT_TARGETS := $(BUILDS:%=lint-%) lint-mbr
ELAB_TARGETS := $(BUILDS:%=elab-%) elab-mbr

# The memory-bandwidth regulator, a block of its own
MBR_TOP := crl_mbr
MBR_LIST := rtl/mbr/crl_mbr.f
MBR_LINT_WAIVERS := rtl/mbr/lint/verilator.vlt

.PHONY: ci lint elab test soak coverage model mutants mutants-ci synth synth-small clean $(LINT_TARGETS) $(ELAB_TARGETS)

# The checks share one pool of job slots, one a core, whether make ci or a single step was
# called. A make that already holds slots from its caller takes no new pool.
JOBS ?= $(shell nproc)
SUB_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
CI_DIR := $(BUILD_DIR)/ci

# Steps of make ci, longest first. They run side by side, each prints its output in one piece
# when it ends, and the summary fails when any step failed.
CI_STEPS := coverage test mutants-ci formal lint elab
CI_RUNS := $(CI_STEPS:%=ci-%)

.PHONY: ci $(CI_RUNS)

ci:
	@mkdir -p $(CI_DIR)
	@rm -f $(CI_STEPS:%=$(CI_DIR)/%.status)
	-@$(MAKE) --no-print-directory -k $(SUB_JOBS) --output-sync=recurse $(CI_RUNS)
	@passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  if [ -f $(CI_DIR)/$$step.status ]; then read status wall cpu < $(CI_DIR)/$$step.status; \
	  else status=missing; wall=0; cpu=0; fi; \
	  if [ "$$status" = 0 ]; then verdict=passed; passed=$$((passed + 1)); \
	  else verdict="FAILED ($$status)"; failed=$$((failed + 1)); fi; \
	  printf '%-12s %-14s %6s s wall %7s s CPU\n' $$step "$$verdict" $$wall $$cpu; \
	done; \
	echo "steps: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# A step's CPU time is that of every process below it, as the shell's times builtin gives it.
# The builtin must run in the recipe's own shell, because a subshell has no children.
$(CI_RUNS): ci-%:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory $* || status=$$?; \
	times > $(CI_DIR)/$*.times; \
	cpu=$$(awk 'END { split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
	  printf "%.0f", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }' $(CI_DIR)/$*.times); \
	echo "$$status $$(( $$(date +%s) - start )) $$cpu" > $(CI_DIR)/$*.status

lint: $(LINT_TARGETS)

$(filter-out lint-mbr,$(LINT_TARGETS)): lint-%: rtl/crl_%.f $(LINT_WAIVERS)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -F $<
	$(SLANG) -Werror --top $(TOP) -F $<

elab: $(ELAB_TARGETS)

$(filter-out elab-mbr,$(ELAB_TARGETS)): elab-%: rtl/crl_%.f
	$(SYNTH_LINT) --top $(TOP) -F $<

lint-mbr: $(MBR_LIST) $(MBR_LINT_WAIVERS)
	$(VERILATOR) --lint-only -Wall --top-module $(MBR_TOP) $(MBR_LINT_WAIVERS) -F $(MBR_LIST)
	$(SLANG) -Werror --top $(MBR_TOP) -F $(MBR_LIST)

elab-mbr: $(MBR_LIST)
	$(SYNTH_LINT) --top $(MBR_TOP) -F $(MBR_LIST)

# Every testbench runs even after a failure, and the target fails if any did
TEST_BENCHES := dv dv/model dv/mbr $(UNIT_BENCHES)
TEST_RUNS := $(TEST_BENCHES:%=test-%)

.PHONY: $(TEST_RUNS)

test:
	@mkdir -p $(CI_DIR)/test
	@rm -f $(CI_DIR)/test/*.status
	-@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(TEST_RUNS)
	@passed=0; failed=0; \
	for bench in $(TEST_BENCHES); do \
	  if [ "$$(cat $(CI_DIR)/test/$$(echo $$bench | tr / -).status 2>/dev/null)" = 0 ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "testbench $$bench failed"; \
	  fi; \
	done; \
	echo "testbenches: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Random soak, SEEDS seeds on every build (make test runs four seeds a build)
SEEDS ?= 10

soak:
	$(MAKE) -C dv soak SEEDS=$(SEEDS)

$(TEST_RUNS): test-%:
	@status=0; $(MAKE) -C $* test || status=$$?; \
	echo $$status > $(CI_DIR)/test/$(subst /,-,$*).status

# Partition isolation target on the 256-set build, outside the regular suite for its run time
.PHONY: isolation
isolation:
	$(MAKE) -C dv isolation

# Line and branch coverage of each block's top-level suite under Verilator, with its test plan's
# cover points. Both blocks are measured even when one fails.
MBR_COVERAGE_BUILD := $(abspath $(BUILD_DIR)/mbr-coverage)

.PHONY: coverage-slice coverage-mbr

coverage:
	$(MAKE) --no-print-directory -k coverage-slice coverage-mbr

coverage-slice:
	$(MAKE) -C dv coverage

coverage-mbr:
	@rm -rf $(MBR_COVERAGE_BUILD)/tb-verilator/mbr/test_*
	@status=0; \
	$(MAKE) --no-print-directory -C dv/mbr test-verilator BUILD=$(MBR_COVERAGE_BUILD) || status=1; \
	$(PYTHON) dv/coverage/coverage.py --rtl rtl/mbr --exclusions dv/coverage/exclusions.txt \
		--known dv/mbr/tests/known_failures.txt --out $(MBR_COVERAGE_BUILD)/report \
		$(MBR_COVERAGE_BUILD)/tb-verilator/mbr/test_*/ || status=1; \
	test $$status -eq 0

# Synthesis at the slow corner with the RAM macros. The full slice is timed by make synth,
# and the layout size by make synth-small.
SYN_DIR := $(BUILD_DIR)/syn
SYNTH_SDC := syn/crl_llc_slice.sdc
SYNTH_LISTS := rtl/crl_default.f rtl/crl_ram_macros.f
SYNTH_UNITS := u_ingress u_tag_pipe u_mshr_file u_data_banks u_wbb u_responses u_regs
SYNTH_LIBS := $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)

synth:
	$(call SYNTH_RUN,$(SYN_DIR),$(TOP),$(SYNTH_LISTS),SETS=2048 MSHRS=48,$(SYNTH_UNITS),$(SYNTH_SDC),$(SYNTH_LIBS),$(ASAP7_DONT_USE),i_rst_n)

synth-small:
	$(call SYNTH_RUN,$(SYN_DIR)/small,$(TOP),$(SYNTH_LISTS),SETS=256 MSHRS=16,$(SYNTH_UNITS),$(SYNTH_SDC),$(SYNTH_LIBS),$(ASAP7_DONT_USE),i_rst_n)

# The regulator is synthesized whole, with its beat RAM on macros
MBR_SYN_DIR := $(SYN_DIR)/mbr
MBR_SDC := syn/crl_mbr.sdc
MBR_SYNTH_UNITS := u_read_queues u_write_queues u_read_arbiter u_write_arbiter u_budget u_downstream u_regs

# The regulator takes its own synthesis options, see tools/tools.mk
.PHONY: synth-mbr
synth-mbr: SYNTH_OPTIONS = $(MBR_SYNTH_OPTIONS)
synth-mbr:
	$(call SYNTH_RUN,$(MBR_SYN_DIR),$(MBR_TOP),$(MBR_LIST) rtl/crl_ram_macros.f,,$(MBR_SYNTH_UNITS),$(MBR_SDC),$(SYNTH_LIBS),$(ASAP7_DONT_USE),i_rst_n)

# Layout of the synth-small and synth-mbr netlists and their equivalence with the RTL (not run in CI)
include tools/pnr.mk

# Gate-level runs from unknown values of the routed and the synthesized netlist (not run in CI)
.PHONY: gate gate-synth
gate:
	$(MAKE) -C dv gate GATE_NETLIST=$(PNR_RESULTS)/6_final.v GATE_NAME=routed

gate-synth:
	$(MAKE) -C dv gate GATE_NETLIST=$(abspath $(SYN_DIR)/small/$(TOP).v) GATE_NAME=synth

# The same for the regulator's routed and synthesized netlists
.PHONY: gate-mbr gate-mbr-synth
gate-mbr:
	$(MAKE) -C dv/mbr gate GATE_NETLIST=$(MBR_PNR_RESULTS)/6_final.v GATE_NAME=routed

gate-mbr-synth:
	$(MAKE) -C dv/mbr gate GATE_NETLIST=$(abspath $(MBR_SYN_DIR)/$(MBR_TOP).v) GATE_NAME=synth

model:
	$(MAKE) -C dv/protocol all
	$(MAKE) -C dv/mbr/protocol all

# Formal proofs at small sizes, and the same properties in simulation. Both halves run
# even when the first fails.
.PHONY: formal

formal:
	@status=0; \
	$(MAKE) -C dv/formal prove || status=1; \
	$(MAKE) -C dv/formal sim || status=1; \
	test $$status -eq 0

# One-line RTL faults from dv/mutants/mutants.tsv, each run on its own copy of the RTL. CI runs
# the rows of the units listed here, and a unit joins the list once its own tests pass.
MUTANT_JOBS ?= $(JOBS)
MUTANT_UNITS := ingress mshr tag_pipe banks wbb responses regs feedback maint predictor \
	mbr_queues mbr_budget mbr_downstream mbr

# Under make -j the runner takes a job slot for each run beyond its first
mutants:
	+$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --out $(BUILD_DIR)/mutants

mutants-ci:
	+$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --out $(BUILD_DIR)/mutants-ci --units $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD_DIR)
