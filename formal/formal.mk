# SymbiYosys proofs, one folder per unit under formal/

BUILD ?= build
SBY ?= sby
VERILATOR ?= $(firstword $(wildcard /usr/local/bin/verilator) verilator)

FORMAL_BUILD := $(CURDIR)/$(BUILD)/formal
FORMAL_TIMEOUT ?= 600

# Proofs as folder:task, where an empty task runs the folder's only task
FORMAL_PROOFS := \
  ingress:count \
  ingress:order \
  ingress:data \
  ingress:cover \
  ft_queue:prove \
  ft_queue:cover \
  fft_reorder: \
  history: \
  out_buf:stable \
  out_buf:records \
  out_buf:cover \
  regs_counters:prove \
  regs_counters:cover

# Harness runs in Verilator with random stimulus, each with its unit's sources
FORMAL_SIMS := ingress ft_queue fft_reorder history
FORMAL_SIM_SOURCES_ingress := rtl/fmg_ram_1r1w.sv rtl/fmg_ingress.sv
FORMAL_SIM_SOURCES_ft_queue := rtl/fmg_ram_1r1w.sv rtl/fmg_ft_queue.sv
FORMAL_SIM_SOURCES_fft_reorder := rtl/fmg_ram_sp.sv rtl/fmg_fft_reorder.sv
FORMAL_SIM_SOURCES_history := rtl/fmg_ram_sp.sv rtl/fmg_history.sv

.PHONY: formal formal-proofs formal-sims

formal: formal-proofs formal-sims

# A proof passes only on sby's PASS. FAIL, UNKNOWN, TIMEOUT and ERROR all fail.
formal-proofs:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  folder=$${proof%%:*}; task=$${proof#*:}; \
	  name=$$folder$${task:+_$$task}; \
	  start=$$(date +%s); \
	  if (cd formal/$$folder && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	      $(SBY) -f -d $(FORMAL_BUILD)/$$name $$folder.sby $$task) \
	      > $(FORMAL_BUILD)/$$name.log 2>&1; then \
	    result=PASS; \
	  else \
	    result=FAIL; status=1; \
	    grep -E 'failed assertion|unreached cover|ERROR|TIMEOUT|UNKNOWN' \
	      $(FORMAL_BUILD)/$$name.log | head -n 10; \
	  fi; \
	  echo "$$result: formal $$name ($$(( $$(date +%s) - start )) s)"; \
	done; \
	exit $$status

# The harness assertions are concurrent SVA, so the same checks run here
formal-sims:
	@mkdir -p $(FORMAL_BUILD)/sim
	@status=0; \
	$(foreach unit,$(FORMAL_SIMS), \
	  top=fmg_$(unit)_formal_tb; log=$(FORMAL_BUILD)/sim/$(unit).log; \
	  if $(VERILATOR) --binary -j 2 --assert --timing -Wno-fatal -Wno-lint -Wno-style \
	      --top-module $$top -Mdir $(FORMAL_BUILD)/sim/$(unit) rtl/fmg_pkg.sv \
	      $(FORMAL_SIM_SOURCES_$(unit)) formal/$(unit)/fmg_$(unit)_formal.sv \
	      formal/$(unit)/$$top.sv > $$log 2>&1 \
	      && $(FORMAL_BUILD)/sim/$(unit)/V$$top >> $$log 2>&1 \
	      && grep -q '^PASS: ' $$log; then \
	    echo "PASS: formal sim $(unit)"; \
	  else \
	    grep -E '%Error|Assertion failed' $$log | head -n 5; \
	    echo "FAIL: formal sim $(unit) (log in $$log)"; status=1; \
	  fi;) \
	exit $$status
