# Protocol models of the release, acquire and link protocol and of the slice
# tag pipeline, checked with rumur. Run from the top with make model.

RUMUR ?= rumur
CC := gcc
CFLAGS := -O2 -mcx16
BUILD_DIR := ../../build/model
RUN_TIMEOUT ?= 300

MODELS := bth_protocol bth_pipeline

# The messages model has a no-op rule for the drained state, so a state
# with no enabled rule is a deadlock. The pipeline model's clock is always
# enabled, so it checks progress with a liveness property instead.
RUMUR_FLAGS.bth_protocol := --deadlock-detection stuck
RUMUR_FLAGS.bth_pipeline := --deadlock-detection off

.PHONY: all clean
.DELETE_ON_ERROR:

# Both models run even when the first fails, and make still fails.
MAKEFLAGS += --keep-going

all: $(MODELS:%=$(BUILD_DIR)/%.checked)
	@for model in $(MODELS); do \
	  echo "$$model: $$(grep -E 'states, .* rules fired' $(BUILD_DIR)/$$model.log | tr -s ' \t' ' ')"; \
	done

$(MODELS:%=$(BUILD_DIR)/%.c): $(BUILD_DIR)/%.c: %.m | $(BUILD_DIR)
	@command -v $(RUMUR) > /dev/null || { echo "$(RUMUR) is not installed (Debian package rumur)"; exit 1; }
	$(RUMUR) --quiet $(RUMUR_FLAGS.$*) --output $@ $<

$(MODELS:%=$(BUILD_DIR)/%): $(BUILD_DIR)/%: $(BUILD_DIR)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A run passes only if the checker exits 0: no failed invariant, assertion or
# liveness property, no deadlock, and every cover hit.
$(MODELS:%=$(BUILD_DIR)/%.checked): $(BUILD_DIR)/%.checked: $(BUILD_DIR)/%
	@rm -f $@
	@echo "checking $*, at most $(RUN_TIMEOUT) s"
	@start=$$(date +%s); \
	timeout $(RUN_TIMEOUT) $< > $(BUILD_DIR)/$*.log 2>&1; status=$$?; \
	echo "$* ran $$(( $$(date +%s) - start )) s, exit $$status, log in $(BUILD_DIR)/$*.log"; \
	if [ $$status -eq 124 ]; then echo "$*: timed out after $(RUN_TIMEOUT) s"; exit 1; fi; \
	if [ $$status -ne 0 ]; then \
	  grep -A4 -E 'error trace for|not hit' $(BUILD_DIR)/$*.log | head -40; \
	  echo "$*: failed"; exit 1; \
	fi
	@touch $@

$(BUILD_DIR):
	mkdir -p $@

clean:
	rm -rf $(BUILD_DIR)
