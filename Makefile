# Feshie-EMB build and test

BUILD     ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

VLT_FLAGS := --binary --timing --assert -j 0 -O2 \
             --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style
VLT_RUN   := +verilator+rand+reset+2

TESTS :=

.PHONY: all lint test elab clean
all: lint test elab

include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))

# Tests listed in KNOWN_FAIL still run; their failure is reported, not fatal
KNOWN_FAIL :=

test:
	@failed=""; \
	for t in $(TESTS); do \
	  echo "=== test-$$t"; \
	  if $(MAKE) --no-print-directory test-$$t; then :; \
	  elif echo " $(KNOWN_FAIL) " | grep -q " $$t "; then \
	    echo "=== test-$$t failed (known issue, not counted)"; \
	  else failed="$$failed $$t"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "test: FAILED:$$failed"; exit 1; fi; \
	echo "test: all test groups passed"

clean:
	rm -rf $(BUILD)
