# Huasco-FH build, lint, test and implementation targets

SHELL := /bin/bash
BUILD ?= build
SEEDS ?= 1 2 3
UNIT_TIMEOUT ?= 300
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

UNITS := hfh_rx hfh_hdr hfh_chan hfh_arb hfh_gap hfh_split hfh_fld hfh_sym hfh_book hfh_sweep hfh_out hfh_csr
BUILT_UNITS := $(foreach u,$(UNITS),$(if $(wildcard rtl/$(u)/$(u).f),$(u)))
TOP := $(if $(wildcard rtl/hfh_top.f),hfh_top,)
UNIT_TESTS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

LIB_F := rtl/hfh_lib.f
MACRO_F := rtl/macros/sim/macros.f
unit_f = -f $(LIB_F) -f $(MACRO_F) $(foreach u,$(BUILT_UNITS),-f rtl/$(u)/$(u).f) $(if $(TOP),-f rtl/hfh_top.f)

VERILATOR ?= verilator

# Verilator's C++ goes through ccache where it is installed, so a mutant copy recompiles only the
# files its changed module touches. The cache is shared by the copies under build/mutants.
CCACHE := $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif
VFLAGS := --timing --assert -Wno-fatal -Wno-DECLFILENAME +define+HFH_ASSERT rtl/lint.vlt
CXX_OPT ?= -O0
VSIM_FLAGS := --binary -j $(JOBS) --x-assign unique --x-initial unique -O2 \
  -CFLAGS $(CXX_OPT) -CFLAGS -march=x86-64
SLANG ?= slang

.PHONY: all ci lint elab test test-unit test-top coverage formal mutants model synth pnr clean

all: lint elab test

# LINT
# Verilator -Wall and slang on the full and reduced builds of the top, or of each unit alone until
# the top exists; waivers with their reasons in rtl/lint.vlt.
LINT_TOPS := $(if $(TOP),hfh_top,$(BUILT_UNITS))

lint:
	@set -e; for build in full reduced; do \
	  def=$$([ $$build = reduced ] && echo HFH_REDUCED || echo HFH_FULL); \
	  for top in $(LINT_TOPS); do \
	    echo "lint $$build $$top"; \
	    files="$$([ -n "$(TOP)" ] && echo '$(unit_f)' || echo "-f $(LIB_F) -f $(MACRO_F) -f rtl/$$top/$$top.f")"; \
	    $(VERILATOR) --lint-only -Wall --timing +define+HFH_ASSERT +define+$$def rtl/lint.vlt \
	      $$files --top-module $$top > $(BUILD)/lint.log.tmp 2>&1 || true; \
	    if grep -q '%\(Warning\|Error\)' $(BUILD)/lint.log.tmp; then cat $(BUILD)/lint.log.tmp; exit 1; fi; \
	    $(SLANG) -q -D $$def -D HFH_ASSERT $$files --top $$top; \
	  done; \
	done
	@echo "lint: PASS"

$(BUILD):
	@mkdir -p $(BUILD)

lint elab test: | $(BUILD)

# ELAB
# Yosys with read_slang on every unit and the top: no latch, combinational loop, undriven or multiply driven net.
elab:
	@set -e; for top in $(BUILT_UNITS) $(TOP); do \
	  echo "elab $$top"; \
	  scripts/elab.sh $$top "$(unit_f)" $(BUILD)/elab; \
	done
	@echo "elab: PASS"

# TEST
# Unit testbenches in dv/unit/<unit>/ build with the library, their own unit and what files.f adds.
test: test-unit test-top

# Testbenches that also check what the reduced build leaves out
REDUCED_UNIT_TESTS := hfh_chan hfh_csr

test-unit:
	@set -e; for t in $(UNIT_TESTS); do $(MAKE) --no-print-directory unit-$$t; done; \
	for t in $(REDUCED_UNIT_TESTS); do $(MAKE) --no-print-directory unit-reduced-$$t; done

# unit-reduced-<unit> runs the same testbench on the reduced build, in a build tree of its own
UNIT_DEFINES ?=

unit-reduced-%:
	@$(MAKE) --no-print-directory unit-$* BUILD=$(BUILD)/reduced UNIT_DEFINES=+define+HFH_REDUCED

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@$(VERILATOR) $(VFLAGS) $(VSIM_FLAGS) $(UNIT_DEFINES) -f $(LIB_F) -f $(MACRO_F) \
	  $(if $(wildcard rtl/$*/$*.f),-f rtl/$*/$*.f) -f dv/unit/$*/files.f \
	  --top-module tb_$* -Mdir $(BUILD)/unit/$*/obj -o ../sim > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@whole=$$(grep -q '^\*' dv/unit/$*/known_failures 2>/dev/null && echo 1 || echo 0); \
	for seed in $(SEEDS); do \
	  timeout $(UNIT_TIMEOUT) $(BUILD)/unit/$*/sim +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +known_failures=$$(grep -v '^[#*]' dv/unit/$*/known_failures 2>/dev/null | cut -d' ' -f1 | paste -sd, -) \
	    > $(BUILD)/unit/$*/seed$$seed.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^PASS' $(BUILD)/unit/$*/seed$$seed.log; then \
	    tail -30 $(BUILD)/unit/$*/seed$$seed.log; \
	    if [ $$whole = 1 ]; then echo "unit $* seed $$seed: FAIL, a known issue (rc $$rc)"; continue; fi; \
	    echo "unit $* seed $$seed: FAIL"; exit 1; fi; \
	  echo "unit $* seed $$seed: PASS"; \
	done

# A top-level test listed in dv/known_failures.txt fails without failing the target; every other
# failure does. The list and its reasons are the README's known issues.
test-top:
	@if [ ! -f dv/top/top.mk ]; then echo "test-top: no top-level suite"; exit 1; fi
	@mkdir -p $(BUILD)/top
	@$(MAKE) --no-print-directory -f dv/top/top.mk top-tests BUILD=$(BUILD) 2>&1 | tee $(BUILD)/top/suite.log || true
	@grep -q '^top-tests: \(PASS\|FAIL\)' $(BUILD)/top/suite.log || { echo "test-top: the suite did not run to its end"; exit 1; }
	@failed=$$(cat $(BUILD)/top/logs/failed 2>/dev/null | cut -d: -f1 | sort -u); \
	known=$$(grep -v '^#' dv/known_failures.txt 2>/dev/null | cut -d' ' -f1); \
	bad=0; for test in $$failed; do \
	  if echo "$$known" | grep -qx "$$test"; then echo "test-top: $$test fails, a known issue"; \
	  else echo "test-top: $$test FAILED"; bad=1; fi; \
	done; \
	for test in $$known; do echo "$$failed" | grep -qx "$$test" || echo "test-top: $$test listed as failing but passed"; done; \
	exit $$bad

-include model/model.mk
-include syn/syn.mk
-include dv/coverage.mk

clean:
	rm -rf $(BUILD)

# CI
# The README's test command: lint, elab, unit testbenches on CI_SEEDS, the top-level suite and the
# mutants that have joined. make test runs the unit testbenches on every seed of SEEDS.
CI_SEEDS ?= 1

ci: lint elab
	@$(MAKE) --no-print-directory test-unit SEEDS="$(CI_SEEDS)"
	@$(MAKE) --no-print-directory test-top
	@$(MAKE) --no-print-directory mutants

# MUTANTS
# Deliberate one-line faults from dv/mutants/mutants.tsv, each applied to a copy and run against its test.
# The time limit covers the build of the copy, which for hfh_arb takes several minutes.
mutants:
	@python3 scripts/mutants.py run --jobs $(JOBS) --timeout 1800 $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# FORMAL
# SymbiYosys runs of formal/*.sby, then the exactly-once checks as concurrent SVA in Verilator.
# An undecided or failed proof fails the target unless formal/known_failures lists it with its
# reason; every run is reported either way.
FORMAL_SEEDS ?= 1 2 3
FORMAL_EPISODES ?= 2000
# Waivers of open exactly-once findings, for example +define+SEQ_ONCE_STALE_RANGES (doc/formal.rst)
FORMAL_SVA_DEFINES ?=
FORMAL_SVA_F := -f $(LIB_F) -f $(MACRO_F) rtl/hfh_arb/hfh_arb_pkg.sv rtl/hfh_arb/hfh_arb_rules.sv \
  rtl/hfh_arb/hfh_arb_engine_issue.sv rtl/hfh_arb/hfh_arb_engine_compare.sv \
  rtl/hfh_arb/hfh_arb_engine_events.sv rtl/hfh_arb/hfh_arb_engine.sv -f dv/formal_sva/files.f

.PHONY: formal-sva

formal:
	@mkdir -p $(BUILD)/formal; ls formal/*.sby >/dev/null 2>&1 || { echo "formal: no proof files"; exit 1; }; \
	known=$$(grep -v '^#' formal/known_failures 2>/dev/null | cut -d' ' -f1); bad=0; \
	for proof in formal/*.sby; do \
	  name=$$(basename $$proof .sby); start=$$(date +%s); \
	  sby -f -d $(BUILD)/formal/$$name $$proof > $(BUILD)/formal/$$name.log 2>&1 || true; \
	  took=$$(( $$(date +%s) - start )); \
	  if grep -q "DONE (PASS" $(BUILD)/formal/$$name.log; then echo "formal $$name: PASS ($$took s)"; \
	  elif echo "$$known" | grep -qx "$$name"; then echo "formal $$name: FAIL, a known issue ($$took s)"; \
	  else tail -20 $(BUILD)/formal/$$name.log; echo "formal $$name: FAIL ($$took s)"; bad=1; fi; \
	done; \
	if $(MAKE) --no-print-directory formal-sva; then :; \
	elif echo "$$known" | grep -qx "formal-sva"; then echo "formal-sva: FAIL, a known issue"; \
	else bad=1; fi; \
	exit $$bad

formal-sva:
	@mkdir -p $(BUILD)/formal_sva
	@$(VERILATOR) $(VFLAGS) $(VSIM_FLAGS) $(FORMAL_SVA_DEFINES) $(FORMAL_SVA_F) --top-module tb_seq_once \
	  -Mdir $(BUILD)/formal_sva/obj -o ../sim > $(BUILD)/formal_sva/build.log 2>&1 \
	  || { tail -40 $(BUILD)/formal_sva/build.log; exit 1; }
	@for seed in $(FORMAL_SEEDS); do \
	  timeout $(UNIT_TIMEOUT) $(BUILD)/formal_sva/sim +seed=$$seed +episodes=$(FORMAL_EPISODES) \
	    +verilator+seed+$$seed +verilator+error+limit+1000 > $(BUILD)/formal_sva/seed$$seed.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -ne 0 ] || grep -q '%Error' $(BUILD)/formal_sva/seed$$seed.log || \
	     ! grep -q '^PASS' $(BUILD)/formal_sva/seed$$seed.log; then \
	    grep -m5 -E 'Error|FAIL' $(BUILD)/formal_sva/seed$$seed.log; echo "formal-sva seed $$seed: FAIL"; exit 1; fi; \
	  grep 'harness:' $(BUILD)/formal_sva/seed$$seed.log; echo "formal-sva seed $$seed: PASS"; \
	done
