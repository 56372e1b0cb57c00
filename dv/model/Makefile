# =============================================================================
# Makefile
# Murphi models of the rollback and store-gate protocols
# =============================================================================

BUILD   ?= ../../build/model
RUMUR   ?= rumur
CC      ?= cc
THREADS ?= 2
LIMIT   ?= 300

RUMUR_FLAGS := --deadlock-detection stuck --threads $(THREADS)
CFLAGS      := -O2 -mcx16

# The rollback model runs five times: without the liveness pass, once with
# every event but the mode change and once with every event but the
# interrupt, then the liveness pass with the interrupt and with the mode
# change in turn, and with faults only at a retry limit of 2 and three
# faults. A pass over all events together runs past five minutes on two
# threads.
RUNS := kun_rollback_safety_irq kun_rollback_safety_mode kun_rollback_live_irq \
        kun_rollback_live_mode kun_rollback_retry kun_store_gate

# Rule switches that reproduce each counterexample when set false
ROLLBACK_RULES := RULE_FREEZE RULE_FLUSH RULE_HOLD_IRQ RULE_QUIESCE_CHK \
                  RULE_DRAIN_CHK RULE_DRAIN_CANCEL RULE_BCAST_FIRST \
                  RULE_HOLD_MODE RULE_SQUASH_FIRST RULE_TRAIL_LINE \
                  RULE_GRACE_WAIT
GATE_RULES     := RULE_KILL_INFLIGHT RULE_VERIFIED_BIT RULE_STORE_THRESH \
                  RULE_THRESH_STALL RULE_SQUASH_WAIT

.PHONY: all counterexamples clean
.SECONDARY:

all: $(RUNS:%=$(BUILD)/%.pass)

# -----------------------------------------------------------------------------
# Model sources of each run
# -----------------------------------------------------------------------------

$(BUILD)/kun_rollback_safety_irq.m: kun_rollback.m | $(BUILD)
	sed -e '/^liveness "every run finishes"/,/;/d' \
	    -e 's/^\(  ENV_MODE  *\): true;/\1: false;/' $< > $@
	! grep -q "^liveness" $@
	test $$(grep -c "^  ENV_.*: false;" $@) -eq 1

$(BUILD)/kun_rollback_safety_mode.m: kun_rollback.m | $(BUILD)
	sed -e '/^liveness "every run finishes"/,/;/d' \
	    -e 's/^\(  ENV_IRQ  *\): true;/\1: false;/' $< > $@
	! grep -q "^liveness" $@
	test $$(grep -c "^  ENV_.*: false;" $@) -eq 1

$(BUILD)/kun_rollback_live_irq.m: kun_rollback.m | $(BUILD)
	sed 's/^\(  ENV_\(HANG\|REFUSE\|SLVERR\|MODE\)  *\): true;/\1: false;/' $< > $@
	test $$(grep -c "^  ENV_.*: false;" $@) -eq 4

$(BUILD)/kun_rollback_live_mode.m: kun_rollback.m | $(BUILD)
	sed 's/^\(  ENV_\(HANG\|REFUSE\|SLVERR\|IRQ\)  *\): true;/\1: false;/' $< > $@
	test $$(grep -c "^  ENV_.*: false;" $@) -eq 4

$(BUILD)/kun_rollback_retry.m: kun_rollback.m | $(BUILD)
	sed -e 's/^\(  ENV_\(IRQ\|MODE\|HANG\|SLVERR\|REFUSE\)  *\): true;/\1: false;/' \
	    -e 's/^\(  RETRY_LIMIT  *\): 1;/\1: 2;/' -e 's/^\(  MAX_FAULTS  *\): 2;/\1: 3;/' $< > $@
	test $$(grep -c "^  ENV_.*: false;" $@) -eq 5
	grep -q "^  RETRY_LIMIT  *: 2;" $@ && grep -q "^  MAX_FAULTS  *: 3;" $@

$(BUILD)/kun_store_gate.m: kun_store_gate.m | $(BUILD)
	cp $< $@

$(BUILD)/cex_kun_rollback_%.m: kun_rollback.m | $(BUILD)
	sed 's/^\(  $*  *\): true;/\1: false;/' $< > $@
	grep -q "^  $*  *: false;" $@

$(BUILD)/cex_kun_store_gate_%.m: kun_store_gate.m | $(BUILD)
	sed 's/^\(  $*  *\): true;/\1: false;/' $< > $@
	grep -q "^  $*  *: false;" $@

# -----------------------------------------------------------------------------
# Verifiers
# -----------------------------------------------------------------------------

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A verifier that finds an error, crashes or runs past the limit fails
$(BUILD)/%.pass: $(BUILD)/%.bin
	@echo "model $*"
	@start=$$(date +%s); \
	timeout $(LIMIT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep "states, .* rules fired" $(BUILD)/$*.log | sed 's/^[ \t]*/  /'; \
	echo "  wall time $$((end - start)) s, exit $$rc"; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
	  echo "model $* FAILED, see $(BUILD)/$*.log"; exit 1; fi
	@touch $@

# -----------------------------------------------------------------------------
# Counterexamples: each rule switched off must produce an error trace
# -----------------------------------------------------------------------------

counterexamples: $(ROLLBACK_RULES:%=$(BUILD)/cex_kun_rollback_%.fail) \
                 $(GATE_RULES:%=$(BUILD)/cex_kun_store_gate_%.fail)

$(BUILD)/cex_%.fail: $(BUILD)/cex_%.bin
	@echo "counterexample $*"
	@timeout $(LIMIT) $< > $(BUILD)/cex_$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 124 ] || ! grep -q "error trace for\|property .* violated" \
	     $(BUILD)/cex_$*.log; then \
	  echo "  no counterexample, see $(BUILD)/cex_$*.log"; exit 1; fi; \
	grep -A2 "error trace for" $(BUILD)/cex_$*.log | tail -1; \
	grep "property .* violated" $(BUILD)/cex_$*.log || true; \
	echo "  trace of $$(grep -c ' fired\.' $(BUILD)/cex_$*.log) steps"
	@touch $@

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
