# Flamingo-OFDMRX lint, elaboration, tests and mutants

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
VERILATOR ?= $(firstword $(wildcard /usr/local/bin/verilator) verilator)
SLANG ?= slang
YOSYS ?= yosys

TOP := fmg_ofdmrx
DESIGN_F := rtl/fmg_ofdmrx.f
WAIVERS := rtl/fmg_lint.vlt

# Shipped builds: stream counts by sample widths
LINT_STREAMS := 1 8 32
LINT_WIDTHS := 12 16

.PHONY: all lint elab test mutants filelists units clean

all: lint elab test

filelists:
	scripts/filelists.sh

# Every unit instantiated by the top needs a file of its own name
units:
	@missing=0; \
	for module in $$(sed -n 's/^  \(fmg_[a-z0-9_]*\) *\(#\|u_\).*/\1/p' rtl/$(TOP).sv | sort -u); do \
	  if [[ ! -f rtl/$$module.sv ]]; then \
	    echo "missing module: $$module (rtl/$$module.sv)"; missing=1; \
	  fi; \
	done; \
	scripts/filelists.sh --check || missing=1; \
	exit $$missing

lint: units
	@mkdir -p $(BUILD)/lint
	@status=0; \
	for streams in $(LINT_STREAMS); do \
	  for width in $(LINT_WIDTHS); do \
	    name=s$${streams}_w$${width}; \
	    params="NUM_STREAMS=$$streams SAMPLE_W=$$width"; \
	    if $(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	        -GNUM_STREAMS=$$streams -GSAMPLE_W=$$width \
	        $(WAIVERS) -f $(DESIGN_F) > $(BUILD)/lint/verilator_$$name.log 2>&1; then \
	      echo "verilator clean: $$params"; \
	    else \
	      grep -E -A4 '^%(Warning|Error)' $(BUILD)/lint/verilator_$$name.log | head -n 40; \
	      echo "verilator FAILED: $$params"; status=1; \
	    fi; \
	    $(SLANG) --top $(TOP) -G NUM_STREAMS=$$streams -G SAMPLE_W=$$width \
	      -f $(DESIGN_F) > $(BUILD)/lint/slang_$$name.log 2>&1; \
	    if grep -q 'Build succeeded: 0 errors, 0 warnings' $(BUILD)/lint/slang_$$name.log; then \
	      echo "slang clean: $$params"; \
	    else \
	      grep -E 'error|warning' $(BUILD)/lint/slang_$$name.log | head -n 40; \
	      echo "slang FAILED: $$params"; status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

elab: units
	@mkdir -p $(BUILD)/elab
	@if TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys \
	    > $(BUILD)/elab/yosys.out 2>&1; then \
	  echo "elab clean: $(TOP)"; \
	else \
	  grep -E -i -B2 -A8 'error|assertion failed|found logic loop|no driver|conflicting' \
	    $(BUILD)/elab/yosys.log | head -n 60; \
	  echo "elab FAILED: $(TOP) (log in $(BUILD)/elab/yosys.log)"; \
	  exit 1; \
	fi

test:
	@scripts/run_tests.sh

mutants:
	@dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

# Coverage, formal proofs, synthesis and layout
include dv/coverage/coverage.mk
include formal/formal.mk
include syn/syn.mk
