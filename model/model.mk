# PROTOCOL MODELS
MODEL_DIR     ?= model
MODEL_BUILD   ?= $(or $(BUILD),build)/model
MODELS        ?= hfh_seq hfh_book_pipe
RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# gcc 12 at -O2 reported an invariant failure of these verifiers as a
# deadlock, so strict aliasing is turned off. Never add -march=native.
MODEL_CFLAGS  ?= -O2 -mcx16 -fno-strict-aliasing

MODEL_BINS := $(MODELS:%=$(MODEL_BUILD)/%)

.PHONY: model model-rumur

model-rumur:
	@command -v $(RUMUR) >/dev/null 2>&1 || \
	  { echo "model: rumur not found, install the Debian package (apt-get install -y rumur)" >&2; exit 1; }

$(MODEL_BUILD):
	mkdir -p $@

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m | model-rumur $(MODEL_BUILD)
	$(RUMUR) --quiet --threads $(MODEL_THREADS) --deadlock-detection stuck --output $@ $<

$(MODEL_BINS): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run passes only if the checker finishes inside the limit, reports no
# error and hits every cover.
model: model-rumur $(MODEL_BINS)
	@fail=0; \
	for name in $(MODELS); do \
	  log=$(MODEL_BUILD)/$$name.log; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$name > $$log 2>&1; status=$$?; \
	  stop=$$(date +%s); \
	  states=$$(grep -E '^[[:space:]]*[0-9]+ states,' $$log | tail -n 1 | sed -E 's/^[[:space:]]*([0-9]+) states.*/\1 states/'); \
	  if [ $$status -eq 124 ]; then \
	    echo "model: $$name FAIL (no result within $(MODEL_TIMEOUT) s)"; fail=1; \
	  elif [ $$status -ne 0 ] || ! grep -q 'No error found' $$log; then \
	    echo "model: $$name FAIL ($$states), see $$log"; \
	    grep -A 2 'error trace for' $$log | tail -n 1; \
	    grep 'not hit' $$log; \
	    fail=1; \
	  else \
	    echo "model: $$name PASS, $$states, $$((stop - start)) s wall"; \
	  fi; \
	done; \
	exit $$fail
