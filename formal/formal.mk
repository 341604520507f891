# SymbiYosys proofs, one folder per unit under formal/

BUILD ?= build
SBY ?= sby
VERILATOR ?= $(firstword $(wildcard /usr/local/bin/verilator) verilator)

FORMAL_BUILD := $(CURDIR)/$(BUILD)/formal
FORMAL_TIMEOUT ?= 1200

# Proofs as folder:task, where an empty task runs the folder's only task
FORMAL_PROOFS := \
  ingress:count \
  ingress:order \
  ingress:data \
  ingress:cover \
  ft_queue:prove \
  ft_queue:cover \
  ft_stale:prove \
  ft_stale:spacing \
  ft_stale:cover \
  fft_reorder: \
  history: \
  out_buf:stable \
  out_buf:records \
  out_buf:frames \
  out_buf:cover \
  regs_counters:prove \
  regs_counters:cover \
  pilot_busy:prove \
  pilot_busy:cover \
  est_busy:prove \
  est_busy:cover \
  pilot_finish:count \
  pilot_finish:prove \
  pilot_finish:cover

# Harness runs in Verilator with random stimulus, each with its unit's sources
FORMAL_SIMS := ingress ft_queue fft_reorder history out_buf
FORMAL_SIM_SOURCES_ingress := rtl/fmg_ram_1r1w.sv rtl/fmg_ingress.sv
FORMAL_SIM_SOURCES_ft_queue := rtl/fmg_ram_1r1w.sv rtl/fmg_ft_queue.sv
FORMAL_SIM_SOURCES_fft_reorder := rtl/fmg_ram_sp.sv rtl/fmg_fft_reorder.sv
FORMAL_SIM_SOURCES_history := rtl/fmg_ram_sp.sv rtl/fmg_history.sv
FORMAL_SIM_SOURCES_out_buf := rtl/fmg_ram_1r1w.sv rtl/fmg_out_buf.sv

FORMAL_JOBS ?= $(shell nproc)
formal_name = $(subst :,_,$(patsubst %:,%,$(1)))
FORMAL_NAMES := $(foreach proof,$(FORMAL_PROOFS),$(call formal_name,$(proof)))
FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_NAMES)))
$(foreach proof,$(FORMAL_PROOFS),\
  $(eval FORMAL_FOLDER_$(call formal_name,$(proof)) := $(word 1,$(subst :, ,$(proof))))\
  $(eval FORMAL_TASK_$(call formal_name,$(proof)) := $(word 2,$(subst :, ,$(proof)))))

.PHONY: formal formal-proofs formal-sims formal-force

formal: formal-proofs formal-sims

formal-force:

# A proof passes only on sby's PASS. FAIL, UNKNOWN, TIMEOUT and ERROR all
# fail, and so does a proof that left no result.
$(FORMAL_BUILD)/%.result: formal-force
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	if (cd formal/$(FORMAL_FOLDER_$*) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	    $(SBY) -f -d $(FORMAL_BUILD)/$* $(FORMAL_FOLDER_$*).sby $(FORMAL_TASK_$*)) \
	    > $(FORMAL_BUILD)/$*.log 2>&1; then \
	  result=PASS; \
	else \
	  result=FAIL; \
	fi; \
	echo "$$result: formal $* ($$(( $$(date +%s) - start )) s)" > $@

# Proofs run side by side and are listed in the order above
formal-proofs:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(FORMAL_RESULTS) || true
	@status=0; \
	for name in $(FORMAL_NAMES); do \
	  result=$$(cat $(FORMAL_BUILD)/$$name.result 2>/dev/null || echo "FAIL: formal $$name no result"); \
	  case "$$result" in \
	    PASS*) ;; \
	    *) status=1; \
	       grep -E 'failed assertion|unreached cover|ERROR|TIMEOUT|UNKNOWN' \
	         $(FORMAL_BUILD)/$$name.log 2>/dev/null | head -n 10 ;; \
	  esac; \
	  echo "$$result"; \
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
