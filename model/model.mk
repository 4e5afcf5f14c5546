# =============================================================================
# model.mk
# Murphi model checks run by make model
# =============================================================================

MODEL_DIR    := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD  ?= build/model
MODEL_NAMES  := lx_order lx_sched_pipe
MODEL_BINS   := $(addprefix $(MODEL_BUILD)/,$(MODEL_NAMES))

RUMUR        ?= rumur
MODEL_CC     ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODEL_LDLIBS := -lpthread

.PHONY: model model-tools

# Each verifier exits non-zero on a failed property, an assertion, an
# error statement or a deadlock. Its output, with any trace, is kept in
# the log beside it.
model: $(MODEL_BINS)
	@for name in $(MODEL_NAMES); do \
	  echo "model: checking $$name"; \
	  if ! $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1; then \
	    cat $(MODEL_BUILD)/$$name.log; \
	    echo "model: $$name FAILED, see $(MODEL_BUILD)/$$name.log" >&2; \
	    exit 1; \
	  fi; \
	  grep -q "No error found" $(MODEL_BUILD)/$$name.log || { \
	    echo "model: $$name gave no result" >&2; exit 1; }; \
	  grep -E "states, .* rules fired" $(MODEL_BUILD)/$$name.log | \
	    sed "s/^[[:space:]]*/model: $$name passed, /"; \
	done

model-tools:
	@command -v $(RUMUR) > /dev/null 2>&1 || { \
	  echo "model: rumur not found, install it with 'apt-get install rumur'" >&2; \
	  exit 1; }

$(MODEL_BINS:%=%.c): $(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m | model-tools
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --quiet --output $@ $<

$(MODEL_BINS): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< $(MODEL_LDLIBS)
