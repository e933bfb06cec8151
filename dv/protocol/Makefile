# Protocol models of the slice, checked with rumur

RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
TIMEOUT ?= 300
BUILD ?= $(abspath ../../build/protocol)

SRC := $(abspath .)

RUMURFLAGS ?= --pack-state off

MESSAGE_RUNS := messages_live messages_safety
PIPELINE_RUNS := pipeline_live pipeline_safety
COUNTER_RUNS := cx_tag_first cx_slot_at_beat cx_pipe_tag_first \
  cx_pipe_slot_at_beat cx_fill_any_wake mu_no_forward mu_no_bubble mu_no_stale \
  mu_no_marker

.PHONY: all messages pipeline counterexamples tools clean

all: tools
	@$(MAKE) --no-print-directory messages pipeline counterexamples

tools:
	@command -v $(RUMUR) >/dev/null || { echo "error: $(RUMUR) not found"; exit 1; }
	@command -v $(CC) >/dev/null || { echo "error: $(CC) not found"; exit 1; }

messages: tools $(addprefix $(BUILD)/,$(addsuffix .pass,$(MESSAGE_RUNS)))
pipeline: tools $(addprefix $(BUILD)/,$(addsuffix .pass,$(PIPELINE_RUNS)))
counterexamples: tools $(addprefix $(BUILD)/,$(addsuffix .fail,$(COUNTER_RUNS)))

# Runs of the fixed models: model, deadlock mode, edits
MODEL_messages_live := crl_messages.m
DEAD_messages_live := off
EDIT_messages_live := -e 's/^  NREQ: 4;/  NREQ: 3;/'

MODEL_messages_safety := crl_messages.m
DEAD_messages_safety := stuck
EDIT_messages_safety := -e '/^liveness/d' -e 's/^  MAX_NOALLOC: 1;/  MAX_NOALLOC: 0;/'

MODEL_pipeline_live := crl_pipeline.m
DEAD_pipeline_live := off
EDIT_pipeline_live := -e 's/^  MAX_NOALLOC: 1;/  MAX_NOALLOC: 0;/'

MODEL_pipeline_safety := crl_pipeline.m
DEAD_pipeline_safety := stuttering
EDIT_pipeline_safety := -e '/^liveness/d'

# The rules as first planned, and the pipeline without each of its rules.
# Each must fail with the given message.
NOLIVE := -e '/^liveness/d'

MODEL_cx_tag_first := crl_messages.m
EDIT_cx_tag_first := $(NOLIVE) -e 's/^  NREQ: 4;/  NREQ: 3;/' -e 's/FIX_TAG_FIRST: true/FIX_TAG_FIRST: false/'
EXPECT_cx_tag_first := read data is not the latest write

MODEL_cx_slot_at_beat := crl_messages.m
EDIT_cx_slot_at_beat := $(NOLIVE) -e 's/^  NREQ: 4;/  NREQ: 3;/' -e 's/FIX_SLOT_AT_BEAT: true/FIX_SLOT_AT_BEAT: false/'
EXPECT_cx_slot_at_beat := hand-over found no free fill slot

MODEL_cx_pipe_tag_first := crl_pipeline.m
EDIT_cx_pipe_tag_first := $(NOLIVE) -e 's/FIX_TAG_FIRST: true/FIX_TAG_FIRST: false/'
EXPECT_cx_pipe_tag_first := read data is not the latest write

MODEL_cx_pipe_slot_at_beat := crl_pipeline.m
EDIT_cx_pipe_slot_at_beat := $(NOLIVE) -e 's/FIX_SLOT_AT_BEAT: true/FIX_SLOT_AT_BEAT: false/'
EXPECT_cx_pipe_slot_at_beat := hand-over found no free fill slot

MODEL_cx_fill_any_wake := crl_pipeline.m
DEAD_cx_fill_any_wake := stuttering
EDIT_cx_fill_any_wake := $(NOLIVE) -e 's/FIX_FILL_ANY_WAKE: true/FIX_FILL_ANY_WAKE: false/'
EXPECT_cx_fill_any_wake := deadlock

MODEL_mu_no_forward := crl_pipeline.m
EDIT_mu_no_forward := $(NOLIVE) -e 's/if t4.statew then pipe\[p\].word := t4.word; endif;//'
EXPECT_mu_no_forward := failed

MODEL_mu_no_bubble := crl_pipeline.m
EDIT_mu_no_bubble := $(NOLIVE) -e 's/return !(pipe\[3\].valid & !pipe\[3\].hit);/return true;/'
EXPECT_mu_no_bubble := tag RAM read in the cycle of a tag write

MODEL_mu_no_marker := crl_messages.m
EDIT_mu_no_marker := $(NOLIVE) -e 's/^  NREQ: 4;/  NREQ: 3;/' -e 's/slot\[s\].alloc & slot\[s\].marked & !slot\[s\].written/slot[s].alloc \& !slot[s].written/'
EXPECT_mu_no_marker := failed

MODEL_mu_no_stale := crl_pipeline.m
EDIT_mu_no_stale := $(NOLIVE) -e 's/if t4.tagw then pipe\[p\].stale := true; endif;//'
EXPECT_mu_no_stale := failed

$(BUILD):
	mkdir -p $@

.SECONDEXPANSION:
$(BUILD)/%.m: $(SRC)/$$(MODEL_$$*) $(SRC)/Makefile | $(BUILD)
	sed -e '' $(EDIT_$*) $(SRC)/$(MODEL_$*) > $@
	@if cmp -s $@ $(SRC)/$(MODEL_$*); then echo "error: the edits for $* changed nothing"; rm -f $@; exit 1; fi

$(BUILD)/%: $(BUILD)/%.m
	$(RUMUR) $(RUMURFLAGS) --deadlock-detection $(or $(DEAD_$*),off) -o $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

# A run passes only when the checker finishes in time with no error.
$(BUILD)/%.pass: $(BUILD)/%
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $<.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(awk '/ states, /{n=$$1} END{print n}' $<.log); \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $<.log; then \
	  echo "$*: pass, $$states states in $${secs}s" | tee $@; \
	elif [ $$rc -eq 124 ]; then \
	  echo "$*: FAIL, time-out after $(TIMEOUT)s (log $<.log)"; exit 1; \
	else \
	  echo "$*: FAIL, exit $$rc (log $<.log)"; grep -A2 'error trace for\|violated' $<.log | head -4; exit 1; \
	fi

# A counterexample replay passes only when the unfixed model fails as expected.
$(BUILD)/%.fail: $(BUILD)/%
	@rm -f $@
	@timeout $(TIMEOUT) $< > $<.log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] && [ $$rc -ne 124 ] && grep -q '$(EXPECT_$*)' $<.log; then \
	  echo "$*: fails as expected ($(EXPECT_$*))" | tee $@; \
	else \
	  echo "$*: FAIL, expected the error '$(EXPECT_$*)' (exit $$rc, log $<.log)"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)

.PRECIOUS: $(BUILD)/%.m $(BUILD)/%
