# Top-level tests of fmg_ofdmrx

ROOT := $(abspath ../..)
BUILD := $(ROOT)/build/tb
VERILATOR ?= /usr/local/bin/verilator
PYTHON ?= python3
TIMEOUT ?= 300
JOBS ?= $(shell nproc)
TESTS ?= $(shell awk 'NF && $$1 !~ /^#/ {print $$1}' tests.txt)

# Builds
PARAMS_s1 := -GNUM_STREAMS=1 -GSAMPLE_W=16
PARAMS_s8 := -GNUM_STREAMS=8 -GSAMPLE_W=16
PARAMS_s32 := -GNUM_STREAMS=32 -GSAMPLE_W=16
PARAMS_s8w12 := -GNUM_STREAMS=8 -GSAMPLE_W=12

# Packages first, then the design, then the bound checkers
RTL_PKGS := $(ROOT)/rtl/fmg_pkg.sv $(filter-out $(ROOT)/rtl/fmg_pkg.sv,$(wildcard $(ROOT)/rtl/fmg_*_pkg.sv))
RTL_CHECKERS := $(wildcard $(ROOT)/rtl/*_checker.sv)
RTL_UNITS := $(filter-out $(RTL_PKGS) $(RTL_CHECKERS),$(wildcard $(ROOT)/rtl/*.sv))
TB_FILES := fmg_tb_pkg.sv fmg_tb_channelizer.sv fmg_tb_apb_master.sv fmg_tb_demapper.sv \
	fmg_tb_scoreboard.sv fmg_tb_top.sv
SOURCES := $(RTL_PKGS) $(RTL_UNITS) $(RTL_CHECKERS) $(addprefix $(CURDIR)/,$(TB_FILES))

# Verilator 5.052 localizes a variable that a split model file still names
# (the 8-stream 12-bit build fails to compile), so localizing is off
VFLAGS := --binary --timing --assert -j 2 --top-module fmg_tb_top \
	-Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1ps \
	--x-assign unique --x-initial unique -fno-localize

# Each test line: name, build, case, plusargs. The seed is the line number.
# The list becomes make variables so that every test is a target of its own.
TEST_VARS := $(BUILD)/tests.mk
$(TEST_VARS): tests.txt
	@mkdir -p $(BUILD)
	@awk 'NF && $$1 !~ /^#/ { name = $$1; config = $$2; kase = $$3; \
	  $$1 = $$2 = $$3 = ""; sub(/^ +/, ""); \
	  printf "CONFIG_%s := %s\nCASE_%s := %s\nSEED_%s := %d\nARGS_%s := %s\n", \
	    name, config, name, kase, name, NR, name, $$0 }' tests.txt > $@
-include $(TEST_VARS)

SELECTED := $(filter $(TESTS),$(shell awk 'NF && $$1 !~ /^#/ {print $$1}' tests.txt))
UNKNOWN := $(filter-out $(SELECTED),$(TESTS))

# A case not committed in dv/tests/cases is generated into the build folder
case_path = $(if $(wildcard $(ROOT)/dv/tests/cases/$(1).beats),$(ROOT)/dv/tests/cases/$(1),$(BUILD)/cases/$(1))

.PHONY: test build verdicts clean FORCE
.DELETE_ON_ERROR:
.SECONDEXPANSION:

build: $(foreach test,$(SELECTED),$(BUILD)/$(CONFIG_$(test))/Vfmg_tb_top)

$(BUILD)/%/Vfmg_tb_top: $(SOURCES)
	@mkdir -p $(BUILD)/$*
	@$(VERILATOR) $(VFLAGS) $(PARAMS_$*) --Mdir $(BUILD)/$* -o Vfmg_tb_top $(SOURCES) \
		> $(BUILD)/$*/build.log 2>&1 || (tail -20 $(BUILD)/$*/build.log; exit 1)

# A case is made again whenever the model changes
MODEL_SOURCES := $(ROOT)/dv/model/gen_cases.py $(wildcard $(ROOT)/dv/model/fmg_model/*.py)

$(BUILD)/cases/%.beats: $(MODEL_SOURCES)
	@mkdir -p $(BUILD)/cases
	@$(PYTHON) $(ROOT)/dv/model/gen_cases.py --case $* --out $(BUILD)/cases \
		> $(BUILD)/cases/$*.log 2>&1 || (tail -5 $(BUILD)/cases/$*.log; exit 1)

# One run. A failing run still writes its verdict, so only a missing build
# or case leaves the verdict file absent.
$(BUILD)/runs/%.verdict: $$(BUILD)/$$(CONFIG_$$*)/Vfmg_tb_top $$(call case_path,$$(CASE_$$*)).beats FORCE
	@mkdir -p $(BUILD)/runs $(BUILD)/logs
	@log=$(BUILD)/logs/$*.log; \
	start=$$(date +%s.%N); \
	timeout $(TIMEOUT) $(BUILD)/$(CONFIG_$*)/Vfmg_tb_top +test=$* \
	  +case=$(call case_path,$(CASE_$*)) $(ARGS_$*) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED_$*) +seed=$(SEED_$*) +verilator+quiet \
	  > $$log 2>&1; \
	status=$$?; \
	end=$$(date +%s.%N); \
	verdict=$$(tail -n 1 $$log); \
	case "$$verdict" in \
	  "PASS: $*") [ $$status -eq 0 ] || verdict="FAIL: $* exit status $$status" ;; \
	  "FAIL: $*"*) ;; \
	  *) [ $$status -eq 124 ] && verdict="FAIL: $* timeout after $(TIMEOUT) s" || \
	       verdict="FAIL: $* no verdict, exit status $$status" ;; \
	esac; \
	echo "$$verdict"; \
	cycles=$$(sed -n 's/^INFO: \([0-9]*\) cycles simulated/\1/p' $$log); \
	echo "$* $(CONFIG_$*) $${cycles:-0} $$start $$end" | \
	  awk '{ s = $$5 - $$4; printf "%s %s %s cycles %.1f s %.0f cycles/s\n", $$1, $$2, $$3, s, (s > 0 ? $$3 / s : 0) }' \
	  > $(BUILD)/runs/$*.result; \
	echo "$$verdict" > $@

verdicts: $(foreach test,$(SELECTED),$(BUILD)/runs/$(test).verdict)

# Runs go side by side and the verdicts are then listed in file order. We
# pass -k so that one broken build or case still lets every other test run.
test: $(TEST_VARS)
	@rm -f $(foreach test,$(SELECTED),$(BUILD)/runs/$(test).verdict $(BUILD)/runs/$(test).result)
	@$(MAKE) --no-print-directory -k -j $(JOBS) verdicts > $(BUILD)/runs.log 2>&1 || true
	@grep -v -E '^(PASS|FAIL): |^make.*(Error|Target .* not remade)' $(BUILD)/runs.log || true
	@failed=0; rm -f $(BUILD)/results.txt; \
	for name in $(SELECTED); do \
	  verdict_file=$(BUILD)/runs/$$name.verdict; \
	  if [ -f $$verdict_file ]; then \
	    verdict=$$(cat $$verdict_file); \
	    cat $(BUILD)/runs/$$name.result >> $(BUILD)/results.txt; \
	  else \
	    verdict="FAIL: $$name not run, build or case failed (see $(BUILD)/runs.log)"; \
	  fi; \
	  echo "$$verdict"; \
	  case "$$verdict" in PASS*) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	for name in $(UNKNOWN); do \
	  echo "FAIL: $$name not in tests.txt"; failed=$$((failed + 1)); \
	done; \
	[ $$failed -eq 0 ]

FORCE:

clean:
	rm -rf $(BUILD)
