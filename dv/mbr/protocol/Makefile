# Order model of the regulator, checked with rumur

RUMUR ?= rumur
CC ?= cc
# At -O2 the C of one run takes two minutes to compile and checks no faster
CFLAGS ?= -O1 -mcx16
TIMEOUT ?= 300
THREADS ?= 1
BUILD ?= $(abspath ../../../build/mbr_protocol)

SRC := $(abspath .)
MODEL := crl_mbr_order.m
RUMURFLAGS ?= --pack-state off --threads $(THREADS) --deadlock-detection stuttering

RUNS := reads writes reads_credit writes_credit
MUTANTS := mu_no_links mu_slot_no_wait mu_slot_no_block mu_w_newest_first mu_skid_stays \
  mu_early_wrong_write mu_wready_early_full

.PHONY: all runs mutants tools clean

all: tools
	@$(MAKE) --no-print-directory runs mutants

tools:
	@command -v $(RUMUR) >/dev/null || { echo "error: $(RUMUR) not found"; exit 1; }
	@command -v $(CC) >/dev/null || { echo "error: $(CC) not found"; exit 1; }

runs: tools $(addprefix $(BUILD)/,$(addsuffix .pass,$(RUNS)))
mutants: tools $(addprefix $(BUILD)/,$(addsuffix .fail,$(MUTANTS)))

# Reads and writes share no ordering state, so each channel runs alone
READS := -e 's/^  NREQ: 3;/  NREQ: 4;/' -e 's/^  NREAD: 3;/  NREAD: 4;/' -e 's/^  NWRITE: 3;/  NWRITE: 0;/'
WRITES := -e 's/^  NREAD: 3;/  NREAD: 0;/'
CREDIT := -e 's/CREDIT_MASTER: false/CREDIT_MASTER: true/'
SMALL_READS := -e 's/^  NWRITE: 3;/  NWRITE: 0;/'

EDIT_reads := $(READS)
EDIT_writes := $(WRITES)
EDIT_reads_credit := $(SMALL_READS) $(CREDIT)
EDIT_writes_credit := $(WRITES) $(CREDIT)

# Each ordering rule removed must break the model
EDIT_mu_no_links := $(SMALL_READS) -e 's/RULE_LINKS: true/RULE_LINKS: false/'
EXPECT_mu_no_links := response out of order for its ID
EDIT_mu_slot_no_wait := $(SMALL_READS) -e 's/RULE_SLOT_WAITS: true/RULE_SLOT_WAITS: false/'
EXPECT_mu_slot_no_wait := response out of order for its ID
EDIT_mu_slot_no_block := $(SMALL_READS) -e 's/RULE_SLOT_BLOCKS: true/RULE_SLOT_BLOCKS: false/'
EXPECT_mu_slot_no_block := another response between the beats of an error burst
EDIT_mu_w_newest_first := $(WRITES) -e 's/f := oldw.fifo\[0\];/f := oldw.fifo[oldw.fifo_count - 1];/'
EXPECT_mu_w_newest_first := W beat taken for another write
EDIT_mu_skid_stays := $(SMALL_READS) -e 's/if old.q\[p\].count < DEPTH | freed = p then/if false then/'
EXPECT_mu_skid_stays := deadlock
EDIT_mu_early_wrong_write := $(WRITES) -e 's/ws.early.slot := s;/ws.early.slot := ch[WRITE].q[p].head;/'
EXPECT_mu_early_wrong_write := W beat taken for another write
EDIT_mu_wready_early_full := $(WRITES) -e 's/ws.wready := !ws.early.valid | /ws.wready := true | /'
EXPECT_mu_wready_early_full := W beat taken while the early register is full

# The mutants fail within seconds, so they are built without optimisation
$(addprefix $(BUILD)/,$(MUTANTS)): CFLAGS := -O0 -w -mcx16

# So are the smaller runs, where -O1 costs more compile time than it saves
$(BUILD)/writes $(BUILD)/reads_credit $(BUILD)/writes_credit: CFLAGS := -O0 -mcx16

$(BUILD):
	mkdir -p $@

$(BUILD)/%.m: $(SRC)/$(MODEL) $(SRC)/Makefile | $(BUILD)
	sed -e '' $(EDIT_$*) $(SRC)/$(MODEL) > $@
	@if cmp -s $@ $(SRC)/$(MODEL); then echo "error: the edits for $* changed nothing"; rm -f $@; exit 1; fi

$(BUILD)/%: $(BUILD)/%.m
	$(RUMUR) $(RUMURFLAGS) -o $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

# A run passes only when the checker finishes in time with no error
$(BUILD)/%.pass: $(BUILD)/%
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $<.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(awk '/ states, /{n=$$1} END{print n}' $<.log); \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $<.log; then \
	  echo "mbr $*: pass, $$states states in $${secs}s" | tee $@; \
	elif [ $$rc -eq 124 ]; then \
	  echo "mbr $*: FAIL, time-out after $(TIMEOUT)s (log $<.log)"; exit 1; \
	else \
	  echo "mbr $*: FAIL, exit $$rc (log $<.log)"; grep -A2 'error trace for\|violated' $<.log | head -4; exit 1; \
	fi

$(BUILD)/%.fail: $(BUILD)/%
	@rm -f $@
	@timeout $(TIMEOUT) $< > $<.log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] && [ $$rc -ne 124 ] && grep -q '$(EXPECT_$*)' $<.log; then \
	  echo "mbr $*: fails as expected ($(EXPECT_$*))" | tee $@; \
	else \
	  echo "mbr $*: FAIL, expected the error '$(EXPECT_$*)' (exit $$rc, log $<.log)"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)

.PRECIOUS: $(BUILD)/%.m $(BUILD)/%
