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

.PHONY: all lint lint-force elab test mutants filelists units clean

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

LINT_JOBS ?= $(shell nproc)
LINT_BUILDS := $(foreach streams,$(LINT_STREAMS),$(foreach width,$(LINT_WIDTHS),s$(streams)_w$(width)))
LINT_RESULTS := $(addprefix $(BUILD)/lint/,$(addsuffix .result,$(LINT_BUILDS)))

# One build, s<streams>_w<width>: both linters, their verdicts kept apart
$(BUILD)/lint/%.result: lint-force
	@mkdir -p $(BUILD)/lint
	@streams=$(word 1,$(subst _w, ,$(patsubst s%,%,$*))); \
	width=$(word 2,$(subst _w, ,$(patsubst s%,%,$*))); \
	params="NUM_STREAMS=$$streams SAMPLE_W=$$width"; \
	{ \
	if $(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	    -GNUM_STREAMS=$$streams -GSAMPLE_W=$$width \
	    $(WAIVERS) -f $(DESIGN_F) > $(BUILD)/lint/verilator_$*.log 2>&1; then \
	  echo "verilator clean: $$params"; \
	else \
	  grep -E -A4 '^%(Warning|Error)' $(BUILD)/lint/verilator_$*.log | head -n 40; \
	  echo "verilator FAILED: $$params"; \
	fi; \
	$(SLANG) --top $(TOP) -G NUM_STREAMS=$$streams -G SAMPLE_W=$$width \
	  -f $(DESIGN_F) > $(BUILD)/lint/slang_$*.log 2>&1; \
	if grep -q 'Build succeeded: 0 errors, 0 warnings' $(BUILD)/lint/slang_$*.log; then \
	  echo "slang clean: $$params"; \
	else \
	  grep -E 'error|warning' $(BUILD)/lint/slang_$*.log | head -n 40; \
	  echo "slang FAILED: $$params"; \
	fi; \
	} > $@

lint-force:

# Builds are linted side by side and reported in order. A build that left
# no result fails too.
lint: units
	@mkdir -p $(BUILD)/lint
	@rm -f $(LINT_RESULTS)
	@$(MAKE) --no-print-directory -k -j $(LINT_JOBS) $(LINT_RESULTS) || true
	@status=0; \
	for name in $(LINT_BUILDS); do \
	  if [[ -f $(BUILD)/lint/$$name.result ]]; then \
	    cat $(BUILD)/lint/$$name.result; \
	    grep -q FAILED $(BUILD)/lint/$$name.result && status=1; \
	  else \
	    echo "lint FAILED: $$name left no result"; status=1; \
	  fi; \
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
