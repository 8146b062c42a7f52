# Murphi models of the issuer and reorder buffer, run outside CI

RUMUR       ?= rumur
MODEL_CC    ?= cc
MODEL_BUILD := $(BUILD)/model
MODELS      := issue_rob_messages rob_release
MODEL_LIMIT := 300
MODEL_THREADS ?= 2

.PHONY: model
model:
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "FAIL model: $(RUMUR) not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@for m in $(MODELS); do \
	  echo "model: generating $$m"; \
	  $(RUMUR) --threads $(MODEL_THREADS) --output $(MODEL_BUILD)/$$m.c model/$$m.m || { echo "FAIL model: $$m does not generate"; exit 1; }; \
	  echo "model: compiling $$m"; \
	  $(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/$$m $(MODEL_BUILD)/$$m.c -lpthread || \
	    { echo "FAIL model: $$m does not compile"; exit 1; }; \
	  echo "model: checking $$m, limit $(MODEL_LIMIT) s"; \
	  timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$$m > $(MODEL_BUILD)/$$m.log 2>&1; rc=$$?; \
	  grep -E "states, .* rules fired" $(MODEL_BUILD)/$$m.log | sed "s/^[[:space:]]*/model: $$m: /"; \
	  if [ $$rc -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$$m.log; then \
	    grep -A12 "error trace" $(MODEL_BUILD)/$$m.log | head -40; \
	    echo "FAIL model: $$m (exit $$rc, see $(MODEL_BUILD)/$$m.log)"; exit 1; \
	  fi; \
	done
	@echo "PASS model"
