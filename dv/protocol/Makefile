SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec

BUILD ?= ../../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS := -O2 -mcx16
TIME_LIMIT ?= 300

MODELS := miss_merge cache_fill

# Each rule below is a constant of its model. Switched off, the model must fail.
miss_merge_RULES := RECHECK_OPEN CHECK_TAG BYPASS_ALLOCATE CLOSE_ON_FIRST_BEAT \
  HOLD_EXPIRED_ENTRY FREE_AFTER_TIMEOUT_WALK STALE_EVERY_ENTRY STALE_BIT
# TAG_WRITE_BLOCKS_READ stays in the cache model but has no counterexample, because only a
# commit writes a tag and a lookup that reads the old tag in that cycle finds it invalid.
cache_fill_RULES := FIP_MISSES VICTIM_BYPASS VICTIM_SKIPS_PINNED COMMIT_ONLY_CLEAN \
  ABANDON_INVALIDATES RELEASE_WITH_TAG_WRITE ONE_WAY_PER_ROW

VARIANTS := $(foreach model,$(MODELS),$(foreach rule,$($(model)_RULES),$(model)-no-$(rule)))

.PHONY: all check-tools counterexamples $(MODELS) $(VARIANTS)
.SECONDARY:

all: $(MODELS)
	@echo "model: $(words $(MODELS)) passed, 0 failed"

check-tools:
	@command -v $(RUMUR) >/dev/null || { echo "rumur not found (Debian package rumur)"; exit 1; }
	@command -v $(CC) >/dev/null || { echo "$(CC) not found"; exit 1; }

$(BUILD):
	mkdir -p $@

# BUILD THE VERIFIERS
$(BUILD)/%.c: %.m | check-tools $(BUILD)
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# RUN A MODEL
# A time-out, a crash or any error fails the run.
$(MODELS): %: $(BUILD)/%
	@echo "checking $@"
	@start=$$(date +%s); status=0; \
	timeout $(TIME_LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$@.log; then \
	  grep -A2 "error trace for the error" $(BUILD)/$@.log || true; \
	  [ $$status -ne 124 ] || echo "$@ did not finish in $(TIME_LIMIT) s"; \
	  echo "$@ failed (exit $$status), see $(BUILD)/$@.log"; exit 1; \
	fi; \
	grep -E "states, .* rules fired" $(BUILD)/$@.log | sed "s/^\s*/$@: /"; \
	echo "$@ passed in $$elapsed s"

# WEAKENED MODELS
# Every protocol rule is switched off in turn and the model must find an error.
counterexamples: $(VARIANTS)
	@echo "counterexamples: $(words $(VARIANTS)) passed, 0 failed"

define variant_source
$(BUILD)/$(1)-no-$(2).m: $(1).m | $(BUILD)
	sed 's/^  $(2): true;/  $(2): false;/' $$< > $$@
	grep -q '^  $(2): false;' $$@
endef
$(foreach model,$(MODELS),$(foreach rule,$($(model)_RULES),\
  $(eval $(call variant_source,$(model),$(rule)))))

$(BUILD)/%.c: $(BUILD)/%.m | check-tools
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(VARIANTS): %: $(BUILD)/%
	@status=0; \
	timeout $(TIME_LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || status=$$?; \
	if [ $$status -ne 1 ] || ! grep -q "error trace for the error" $(BUILD)/$@.log; then \
	  echo "$@ found no error (exit $$status), see $(BUILD)/$@.log"; exit 1; \
	fi; \
	echo "$@: $$(grep -A2 'error trace for the error' $(BUILD)/$@.log | tail -1 | sed 's/^\s*//')"
