# Protocol models

BUILD ?= build
RUMUR ?= rumur
MODELS := bbl_messages bbl_pipeline

.PHONY: model

# Generate, compile and run each model; a run must end with no error found
model:
	@command -v $(RUMUR) >/dev/null || { echo "model: installing rumur"; \
	  apt-get install -y rumur >/dev/null 2>&1 || { apt-get update >/dev/null && apt-get install -y rumur >/dev/null; }; }
	@set -e; mkdir -p $(BUILD)/model; for m in $(MODELS); do \
	  echo "model: $$m"; \
	  $(RUMUR) --deadlock-detection stuck -o $(BUILD)/model/$$m.c model/$$m.m; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread; \
	  if ! $(BUILD)/model/$$m > $(BUILD)/model/$$m.log 2>&1 || ! grep -q "No error found" $(BUILD)/model/$$m.log; then \
	    tail -n 40 $(BUILD)/model/$$m.log; echo "model: $$m FAILED"; exit 1; fi; \
	  echo "model: $$m passed,$$(grep 'states, ' $(BUILD)/model/$$m.log)"; \
	done
