# SYNTHESIS AND LAYOUT
# ORFS runs on at most FLOW_CORES threads, and unit timing runs one unit per make job.
FLOW_CORES ?= 4
UNIT_TIMING := $(BUILD)/syn/unit

.PHONY: synth pnr gate unit-timing

synth:
	@FLOW_CORES=$(FLOW_CORES) scripts/synth.sh

pnr:
	@FLOW_CORES=$(FLOW_CORES) scripts/pnr.sh

gate:
	@FLOW_CORES=$(FLOW_CORES) scripts/pnr.sh gate

# UNIT TIMING
# A unit that does not synthesize is listed as such, and the target then fails after the table.
unit-timing: $(addprefix timing-,$(BUILT_UNITS))
	@cat $(foreach unit,$(BUILT_UNITS),$(UNIT_TIMING)/$(unit).summary)
	@! grep -q "not timed" $(foreach unit,$(BUILT_UNITS),$(UNIT_TIMING)/$(unit).summary)

timing-%:
	@mkdir -p $(UNIT_TIMING)
	@scripts/unit_timing.sh $* $(UNIT_TIMING) > $(UNIT_TIMING)/$*.summary 2> $(UNIT_TIMING)/$*.err \
	  || echo "$* not timed: $$(head -1 $(UNIT_TIMING)/$*.err)" > $(UNIT_TIMING)/$*.summary
