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
UNIT_BENCHES := $(patsubst %/Makefile,%,$(shell grep -l '^test[[:space:]]*:' dv/unit/*/Makefile 2>/dev/null))

LINT_TARGETS := $(BUILDS:%=lint-%)
ELAB_TARGETS := $(BUILDS:%=elab-%)

.PHONY: ci lint elab test soak coverage model mutants mutants-ci synth synth-small clean $(LINT_TARGETS) $(ELAB_TARGETS)

ci: lint test elab formal mutants-ci coverage

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%: rtl/crl_%.f $(LINT_WAIVERS)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -F $<
	$(SLANG) -Werror --top $(TOP) -F $<

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%: rtl/crl_%.f
	$(SYNTH_LINT) --top $(TOP) -F $<

# Every testbench runs even after a failure, and the target fails if any did
test:
	@passed=0; failed=0; \
	for bench in dv $(UNIT_BENCHES); do \
	  if $(MAKE) -C $$bench test; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "testbench $$bench failed"; \
	  fi; \
	done; \
	echo "testbenches: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Random soak, SEEDS seeds on every build (make test runs two seeds a build)
SEEDS ?= 10

soak:
	$(MAKE) -C dv soak SEEDS=$(SEEDS)

# Partition isolation target on the 256-set build, outside the regular suite for its run time
.PHONY: isolation
isolation:
	$(MAKE) -C dv isolation

# Line and branch coverage of the top-level suite under Verilator, with the test plan's cover points
coverage:
	$(MAKE) -C dv coverage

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

model:
	$(MAKE) -C dv/protocol all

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
MUTANT_JOBS ?= 8
MUTANT_UNITS := ingress mshr tag_pipe banks wbb responses regs feedback maint predictor

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --out $(BUILD_DIR)/mutants

mutants-ci:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --out $(BUILD_DIR)/mutants-ci --units $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD_DIR)
