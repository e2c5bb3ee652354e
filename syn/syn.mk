# SYNTHESIS AND LAYOUT
# ORFS runs on at most FLOW_CORES threads, and unit timing runs one unit per make job.
FLOW_CORES ?= 4
UNIT_TIMING := $(BUILD)/syn/unit

PNR_JOBS ?= 2

# The reduced build is past 40,000 cells, so make pnr lays it out unit by unit. hfh_arb alone is
# also past that, so its ports, replay input, engine, buffer and merge are laid out one by one.
# One port of hfh_rx, hfh_hdr and hfh_arb stands for all four. The block gate is the gate-level
# test on the synthesized reduced top.
PNR_BLOCKS := hfh_rx hfh_arb_engine hfh_split hfh_book hfh_csr hfh_fld hfh_sym hfh_gap hfh_arb_buffer \
  hfh_arb_merge hfh_arb_port hfh_out hfh_chan hfh_hdr hfh_arb_replay hfh_sweep gate

.PHONY: synth pnr gate gate-rtl unit-timing

synth:
	@FLOW_CORES=$(FLOW_CORES) scripts/synth.sh

pnr:
	@FLOW_CORES=$(FLOW_CORES) PNR_JOBS=$(PNR_JOBS) scripts/pnr.sh $(PNR_BLOCKS)

pnr-%:
	@FLOW_CORES=$(FLOW_CORES) PNR_JOBS=1 scripts/pnr.sh $*

gate:
	@FLOW_CORES=$(FLOW_CORES) scripts/pnr.sh gate

# The gate-level test on the reduced RTL, through a wrapper that flattens the receive port arrays
# as synthesis does
GATE_RTL := $(BUILD)/gate_rtl

gate-rtl:
	@mkdir -p $(GATE_RTL)
	@$(VERILATOR) +define+HFH_REDUCED +define+GATE_DUT=gate_rtl_top $(VFLAGS) $(VSIM_FLAGS) \
	  --timescale 1ps/1ps $(unit_f) syn/gate_rtl_top.sv syn/gate_tb.v --top-module gate_tb \
	  -Mdir $(GATE_RTL)/obj -o ../sim > $(GATE_RTL)/build.log 2>&1 \
	  || { tail -40 $(GATE_RTL)/build.log; exit 1; }
	@$(GATE_RTL)/sim +verilator+rand+reset+2 > $(GATE_RTL)/sim.log 2>&1; \
	if ! grep -q '^PASS gate_tb' $(GATE_RTL)/sim.log || grep -q '^FAIL' $(GATE_RTL)/sim.log; then \
	  tail -20 $(GATE_RTL)/sim.log; echo "gate-rtl: FAIL"; exit 1; fi; \
	grep '^PASS' $(GATE_RTL)/sim.log

# UNIT TIMING
# A unit that does not synthesize is listed as such, and the target then fails after the table.
unit-timing: $(addprefix timing-,$(BUILT_UNITS))
	@cat $(foreach unit,$(BUILT_UNITS),$(UNIT_TIMING)/$(unit).summary)
	@! grep -q "not timed" $(foreach unit,$(BUILT_UNITS),$(UNIT_TIMING)/$(unit).summary)

timing-%:
	@mkdir -p $(UNIT_TIMING)
	@scripts/unit_timing.sh $* $(UNIT_TIMING) > $(UNIT_TIMING)/$*.summary 2> $(UNIT_TIMING)/$*.err \
	  || echo "$* not timed: $$(head -1 $(UNIT_TIMING)/$*.err)" > $(UNIT_TIMING)/$*.summary
