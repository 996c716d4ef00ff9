# =============================================================================
# model.mk : Build and run the Murphi models with rumur
# =============================================================================

MODEL_DIR   := model
MODEL_BUILD := build/model
MODELS      := queue_protocol cmdq_pipeline

RUMUR       ?= rumur
CC          ?= gcc
RUMUR_FLAGS := --threads 2 --deadlock-detection stuck
CFLAGS      := -O2 -mcx16
TIME_LIMIT  := 300

.PHONY: model $(MODELS:%=model-%)

model: $(MODELS:%=model-%)

# The verifier exits non-zero on an error or counterexample, and timeout
# fails the run when it passes the limit.
$(MODELS:%=model-%): model-%: $(MODEL_BUILD)/%
	@echo "model $*"
	@timeout $(TIME_LIMIT) $< > $<.log 2>&1; status=$$?; \
	  grep -E "states, .* rules fired" $<.log || true; \
	  if [ $$status -eq 124 ]; then echo "model $*: time-out after $(TIME_LIMIT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $<.log; then \
	    sed -n '/error trace for/,/End of the error trace/p' $<.log | head -200; \
	    echo "model $*: FAILED"; exit 1; fi; \
	  echo "model $*: passed"

$(MODEL_BUILD)/%: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread
