# RAM wrapper check, on the flop model and on the macro mapping
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk

BUILD ?= $(ROOT)/build/unit/ram
SEED ?= 1
SUMMARY := ^[0-9]+ passed, [0-9]+ failed$$

RAMS := $(ROOT)/rtl/crl_ram_1p.sv $(ROOT)/rtl/crl_ram_1r1w.sv
TILES := $(ROOT)/rtl/crl_ram_tile_1p.sv $(ROOT)/rtl/crl_ram_tile_1r1w.sv
MACRO_MODELS := $(wildcard $(ROOT)/dv/macros/*.v)
BENCH := $(addprefix $(CURDIR)/,tb_ram_1p_case.sv tb_ram_1r1w_case.sv tb_ram.sv)

flops_FILES := $(RAMS) $(BENCH)
flops_DEFINES :=
macros_FILES := $(RAMS) $(TILES) $(MACRO_MODELS) $(BENCH)
macros_DEFINES := -D CRL_USE_MACROS

.PHONY: test clean run-flops run-macros

# Both models run, and the summary adds them up
test:
	@mkdir -p $(BUILD)
	@status=0; \
	$(MAKE) --no-print-directory run-flops || status=1; \
	$(MAKE) --no-print-directory run-macros || status=1; \
	passed=0; failed=0; \
	for model in flops macros; do \
	  line=$$(grep -E '$(SUMMARY)' $(BUILD)/$$model.log | tail -n 1); \
	  if [ -z "$$line" ]; then failed=$$((failed + 1)); status=1; continue; fi; \
	  passed=$$((passed + $$(echo "$$line" | cut -d' ' -f1))); \
	  failed=$$((failed + $$(echo "$$line" | cut -d' ' -f3))); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$status -eq 0 ] && [ $$failed -eq 0 ]

define RUN_MODEL
run-$(1):
	@mkdir -p $$(BUILD)
	@cd $$(BUILD) && $$(SIM_RUN) $$($(1)_DEFINES) $$($(1)_FILES) --top tb_ram --seed $$(SEED) \
	  > $$(BUILD)/$(1).log 2>&1; status=$$$$?; \
	grep -E 'checked|expected|mapped|$$(SUMMARY)' $$(BUILD)/$(1).log | sed 's/^/$(1): /'; \
	if [ $$$$status -ne 0 ]; then tail -n 20 $$(BUILD)/$(1).log; fi; \
	exit $$$$status
endef

$(foreach model,flops macros,$(eval $(call RUN_MODEL,$(model))))

clean:
	rm -rf $(BUILD)
