# COVERAGE
# Unit testbenches and the top-level suite rebuilt with line, branch and cover-point counters.
COV_DIR := $(BUILD)/coverage
COV_PARALLEL ?= $(if $(filter 1 2,$(JOBS)),$(JOBS),3)
COV_BUILD_JOBS ?= 2
COV_FLAGS := --coverage-line --coverage-user
COV_VSIM_FLAGS := $(filter-out -j $(JOBS),$(VSIM_FLAGS)) -j $(COV_BUILD_JOBS)
COV_PKG := dv/cover/hfh_cover_pkg.sv
TOP_TESTS = $(shell sed -n 's/^ *"\(top_[a-z0-9_]*\)":.*/\1/p' dv/top/tb_top_tests.svh 2>/dev/null)

# A testbench gets the bind modules of its own unit and of every unit its files.f pulls in
cov_units = $(1) $(shell sed -n 's|^-f rtl/\(hfh_[a-z]*\)/.*|\1|p' dv/unit/$(1)/files.f 2>/dev/null)
cov_binds = $(COV_PKG) $(wildcard $(foreach u,$(1),dv/cover/$(u)_cover.sv))

.PHONY: cov-top

coverage:
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/status $(COV_DIR)/annotated
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/status
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(COV_PARALLEL) $(addprefix cov-unit-,$(UNITS)) cov-top
	@python3 scripts/coverage.py --dir $(COV_DIR) --units "$(UNITS)" \
	  --exclusions dv/cover/exclusions.txt --covers dv/cover

# A unit with no testbench, or one that does not build, is verilated alone and run for no
# cycles, so its lines still count, all of them missed.
cov-unit-%:
	@dir=$(COV_DIR)/$*; mkdir -p $$dir $(COV_DIR)/dat $(COV_DIR)/status; \
	if [ ! -f dv/unit/$*/files.f ]; then \
	  echo "no test" > $(COV_DIR)/status/$*; \
	elif ! $(VERILATOR) $(VFLAGS) $(COV_VSIM_FLAGS) $(COV_FLAGS) -f $(LIB_F) -f $(MACRO_F) \
	    $(if $(wildcard rtl/$*/$*.f),-f rtl/$*/$*.f) -f dv/unit/$*/files.f \
	    $(call cov_binds,$(call cov_units,$*)) \
	    --top-module tb_$* -Mdir $$dir/obj -o ../sim > $$dir/build.log 2>&1; then \
	  echo "build failed" > $(COV_DIR)/status/$*; \
	else \
	  passed=0; failed=""; \
	  for seed in $(SEEDS); do \
	    $$dir/sim +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	      +verilator+coverage+file+$(COV_DIR)/dat/$*.seed$$seed.dat > $$dir/seed$$seed.log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -q '^PASS' $$dir/seed$$seed.log; then passed=$$((passed + 1)); \
	    else failed="$$failed $$seed"; fi; \
	  done; \
	  if [ -z "$$failed" ]; then echo "pass $$passed seeds" > $(COV_DIR)/status/$*; \
	  else echo "fail seed$$failed" > $(COV_DIR)/status/$*; fi; \
	fi; \
	echo "coverage $*: $$(cat $(COV_DIR)/status/$*)"; \
	if ! ls $(COV_DIR)/dat/$*.seed*.dat > /dev/null 2>&1 && [ -f rtl/$*/$*.f ]; then \
	  $(VERILATOR) $(VFLAGS) $(COV_VSIM_FLAGS) $(COV_FLAGS) -f $(LIB_F) -f $(MACRO_F) \
	    -f rtl/$*/$*.f $(call cov_binds,$*) --top-module $* -Mdir $$dir/census_obj -o ../census \
	    > $$dir/census.log 2>&1 && \
	  $$dir/census +verilator+coverage+file+$(COV_DIR)/dat/$*.census.dat >> $$dir/census.log 2>&1 \
	  || echo "coverage $*: no census either, see $$dir/census.log"; \
	fi

# The top-level cases are written by dv/top/top.mk before the runs.
cov-top:
	@dir=$(COV_DIR)/top; mkdir -p $$dir $(COV_DIR)/dat $(COV_DIR)/status; \
	if [ -z "$(TOP)" ]; then \
	  echo "not built" > $(COV_DIR)/status/top; \
	elif [ -f dv/top/top.mk ] && ! $(MAKE) --no-print-directory -f dv/top/top.mk top-cases \
	    > $$dir/cases.log 2>&1; then \
	  echo "cases failed" > $(COV_DIR)/status/top; \
	elif ! $(VERILATOR) $(VFLAGS) $(COV_VSIM_FLAGS) $(COV_FLAGS) $(unit_f) -f dv/top/files.f \
	    $(call cov_binds,$(UNITS)) --top-module tb_top -Mdir $$dir/obj -o ../sim \
	    > $$dir/build.log 2>&1; then \
	  echo "build failed" > $(COV_DIR)/status/top; \
	else \
	  passed=0; failed=""; \
	  for test in $(TOP_TESTS); do \
	    for seed in $(SEEDS); do \
	      $$dir/sim +test=$$test +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	        +verilator+coverage+file+$(COV_DIR)/dat/top.$$test.seed$$seed.dat \
	        > $$dir/$$test.seed$$seed.log 2>&1; \
	      rc=$$?; \
	      if [ $$rc -eq 0 ] && grep -q '^PASS' $$dir/$$test.seed$$seed.log; then \
	        passed=$$((passed + 1)); else failed="$$failed $$test/$$seed"; fi; \
	    done; \
	  done; \
	  if [ -z "$$failed" ]; then echo "pass $$passed runs" > $(COV_DIR)/status/top; \
	  else echo "fail$$failed" > $(COV_DIR)/status/top; fi; \
	fi; \
	echo "coverage top: $$(cat $(COV_DIR)/status/top)"
