# COVERAGE
# Unit testbenches and the top-level suite rebuilt with line, branch and cover-point counters.
COV_DIR := $(BUILD)/coverage
COV_PARALLEL ?= $(if $(filter 1 2,$(JOBS)),$(JOBS),3)
COV_BUILD_JOBS ?= 2
COV_FLAGS := --coverage-line --coverage-user
COV_VSIM_FLAGS := $(filter-out -j $(JOBS),$(VSIM_FLAGS)) -j $(COV_BUILD_JOBS)
COV_PKG := dv/cover/hfh_cover_pkg.sv
COV_TOP_JOBS ?= 2
COV_TOP_TESTS = $(shell $(MAKE) --no-print-directory -s -f dv/top/top.mk top-list 2>/dev/null)

# A testbench gets the bind modules of its own unit and of every unit its files.f pulls in
cov_units = $(1) $(shell sed -n 's|^-f rtl/\(hfh_[a-z]*\)/.*|\1|p' dv/unit/$(1)/files.f 2>/dev/null)
cov_binds = $(COV_PKG) $(wildcard $(foreach u,$(1),dv/cover/$(u)_cover.sv))

.PHONY: cov-top

coverage:
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/status $(COV_DIR)/annotated
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/status
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(COV_PARALLEL) $(addprefix cov-unit-,$(UNITS)) cov-top
	@python3 scripts/coverage.py --dir $(COV_DIR) --units "$(UNITS)" \
	  --sources rtl --covers dv/cover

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
	      +known_failures=$$(grep -v '^[#*]' dv/unit/$*/known_failures 2>/dev/null | cut -d' ' -f1 | paste -sd, -) \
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

# The top-level cases are written by dv/top/top.mk before the runs, and every test of its suite
# runs on every seed with the same case directories as there.
cov-top:
	@dir=$(COV_DIR)/top; mkdir -p $$dir $(COV_DIR)/dat $(COV_DIR)/status; \
	if [ -z "$(TOP)" ]; then \
	  echo "not built" > $(COV_DIR)/status/top; \
	elif [ -f dv/top/top.mk ] && ! $(MAKE) --no-print-directory -f dv/top/top.mk top-cases \
	    BUILD=$(BUILD) TOP_SEEDS="$(SEEDS)" > $$dir/cases.log 2>&1; then \
	  echo "cases failed" > $(COV_DIR)/status/top; \
	elif ! $(VERILATOR) $(VFLAGS) $(COV_VSIM_FLAGS) $(COV_FLAGS) $(unit_f) -f dv/top/files.f \
	    $(call cov_binds,$(UNITS)) --top-module tb_top -Mdir $$dir/obj -o ../sim \
	    > $$dir/build.log 2>&1; then \
	  echo "build failed" > $(COV_DIR)/status/top; \
	else \
	  rm -f $$dir/failed; \
	  printf '%s\n' $(foreach t,$(COV_TOP_TESTS),$(foreach s,$(SEEDS),$(t):$(s))) | \
	    xargs -P $(COV_TOP_JOBS) -I{} bash -c 'item={}; test=$${item%%:*}; seed=$${item##*:}; \
	      log=$(COV_DIR)/top/$$test.seed$$seed.log; \
	      $(COV_DIR)/top/sim +test=$$test +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	        +cases=dv/tests/cases +load_cases=$(BUILD)/top/cases/seed$$seed \
	        +verilator+coverage+file+$(COV_DIR)/dat/top.$$test.seed$$seed.dat > $$log 2>&1; \
	      if [ $$? -ne 0 ] || ! grep -q "^PASS" $$log; then echo " $$test/$$seed" >> $(COV_DIR)/top/failed; fi'; \
	  runs=$$(( $(words $(COV_TOP_TESTS)) * $(words $(SEEDS)) )); \
	  if [ ! -f $$dir/failed ]; then echo "pass $$runs runs" > $(COV_DIR)/status/top; \
	  else echo "fail$$(sort $$dir/failed | tr -d '\n')" > $(COV_DIR)/status/top; fi; \
	fi; \
	echo "coverage top: $$(cat $(COV_DIR)/status/top)"
