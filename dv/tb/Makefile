# Top-level tests of fmg_ofdmrx

ROOT := $(abspath ../..)
BUILD := $(ROOT)/build/tb
VERILATOR ?= /usr/local/bin/verilator
PYTHON ?= python3
TIMEOUT ?= 300
TESTS ?= $(shell awk '{print $$1}' tests.txt)

# Builds
PARAMS_s1 := -GNUM_STREAMS=1 -GSAMPLE_W=16
PARAMS_s8 := -GNUM_STREAMS=8 -GSAMPLE_W=16
PARAMS_s32 := -GNUM_STREAMS=32 -GSAMPLE_W=16
PARAMS_s8w12 := -GNUM_STREAMS=8 -GSAMPLE_W=12
CONFIGS := $(sort $(shell awk '{print $$2}' tests.txt))

# Packages first, then the design, then the bound checkers
RTL_PKGS := $(ROOT)/rtl/fmg_pkg.sv $(filter-out $(ROOT)/rtl/fmg_pkg.sv,$(wildcard $(ROOT)/rtl/fmg_*_pkg.sv))
RTL_CHECKERS := $(wildcard $(ROOT)/rtl/*_checker.sv)
RTL_UNITS := $(filter-out $(RTL_PKGS) $(RTL_CHECKERS),$(wildcard $(ROOT)/rtl/*.sv))
TB_FILES := fmg_tb_pkg.sv fmg_tb_channelizer.sv fmg_tb_apb_master.sv fmg_tb_demapper.sv \
	fmg_tb_scoreboard.sv fmg_tb_top.sv
SOURCES := $(RTL_PKGS) $(RTL_UNITS) $(RTL_CHECKERS) $(addprefix $(CURDIR)/,$(TB_FILES))

VFLAGS := --binary --timing --assert -j 2 --top-module fmg_tb_top \
	-Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1ps \
	--x-assign unique --x-initial unique

.PHONY: test build clean

build: $(foreach c,$(CONFIGS),$(BUILD)/$(c)/Vfmg_tb_top)

$(BUILD)/%/Vfmg_tb_top: $(SOURCES)
	@mkdir -p $(BUILD)/$*
	$(VERILATOR) $(VFLAGS) $(PARAMS_$*) --Mdir $(BUILD)/$* -o Vfmg_tb_top $(SOURCES) \
		> $(BUILD)/$*/build.log 2>&1 || (tail -20 $(BUILD)/$*/build.log; exit 1)

# Each test line: name, build, case, plusargs. A case not committed in
# dv/tests/cases is generated into the build folder. Seeds follow the line number.
test:
	@mkdir -p $(BUILD)/logs $(BUILD)/cases
	@rm -f $(BUILD)/results.txt
	@failed=0; line=0; \
	while read -r name config case args; do \
	  line=$$((line + 1)); \
	  case " $(TESTS) " in *" $$name "*) ;; *) continue ;; esac; \
	  log=$(BUILD)/logs/$$name.log; \
	  path=$(ROOT)/dv/tests/cases/$$case; \
	  if [ ! -f $$path.beats ]; then \
	    path=$(BUILD)/cases/$$case; \
	    [ -f $$path.beats ] || $(PYTHON) $(ROOT)/dv/model/gen_cases.py --case $$case \
	      --out $(BUILD)/cases > $(BUILD)/cases/$$case.log 2>&1; \
	  fi; \
	  if ! $(MAKE) --no-print-directory $(BUILD)/$$config/Vfmg_tb_top > $$log.build 2>&1; then \
	    echo "FAIL: $$name build $$config failed"; failed=$$((failed + 1)); continue; \
	  fi; \
	  start=$$(date +%s.%N); \
	  timeout $(TIMEOUT) $(BUILD)/$$config/Vfmg_tb_top +test=$$name +case=$$path $$args \
	    +verilator+rand+reset+2 +verilator+seed+$$line +seed=$$line +verilator+quiet \
	    > $$log 2>&1; \
	  status=$$?; \
	  end=$$(date +%s.%N); \
	  verdict=$$(tail -n 1 $$log); \
	  case "$$verdict" in \
	    "PASS: $$name") [ $$status -eq 0 ] || verdict="FAIL: $$name exit status $$status" ;; \
	    "FAIL: $$name"*) ;; \
	    *) verdict="FAIL: $$name no verdict, exit status $$status" ;; \
	  esac; \
	  echo "$$verdict"; \
	  case "$$verdict" in PASS*) ;; *) failed=$$((failed + 1)) ;; esac; \
	  cycles=$$(sed -n 's/^INFO: \([0-9]*\) cycles simulated/\1/p' $$log); \
	  echo "$$name $$config $${cycles:-0} $$start $$end" | \
	    awk '{ s = $$5 - $$4; printf "%s %s %s cycles %.1f s %.0f cycles/s\n", $$1, $$2, $$3, s, (s > 0 ? $$3 / s : 0) }' \
	    >> $(BUILD)/results.txt; \
	done < tests.txt; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD)
