# Murphi models of the link restart and the slice pipeline (make model)
MODEL_DIR := $(BUILD)/model
MODELS := link pipeline
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_THREADS ?= 2

# the failed property or deadlock, which the trace tail may not reach
MODEL_WHY = grep -h -m1 -E "failed|[Dd]eadlock" $(MODEL_DIR)/$$m.log || true

.PHONY: model

model: $(foreach m,$(MODELS),$(MODEL_DIR)/$(m))
	@for m in $(MODELS); do \
	  echo "model $$m"; \
	  start=$$SECONDS; \
	  if ! ( cd $(MODEL_DIR) && ./$$m > $$m.log 2>&1 ); then \
	    tail -60 $(MODEL_DIR)/$$m.log; $(MODEL_WHY); echo "model $$m: FAIL"; exit 1; \
	  fi; \
	  grep -q "No error found" $(MODEL_DIR)/$$m.log || { tail -60 $(MODEL_DIR)/$$m.log; $(MODEL_WHY); echo "model $$m: FAIL"; exit 1; }; \
	  grep -E "states, .* rules fired" $(MODEL_DIR)/$$m.log; \
	  echo "model $$m: pass in $$((SECONDS - start)) s"; \
	done

.PRECIOUS: $(MODEL_DIR)/%.c

$(MODEL_DIR)/%.c: model/%.m
	@mkdir -p $(MODEL_DIR)
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found (apt package rumur)"; exit 1; }
	$(RUMUR) --threads $(MODEL_THREADS) --pack-state off --deadlock-detection stuck --output $@ $<

# No -march=native: the verifier must run on any x86-64 host.
$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(MODEL_CC) -std=c11 -O2 -mcx16 -o $@ $< -lpthread
