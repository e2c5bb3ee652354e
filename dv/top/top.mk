SHELL := /bin/bash
BUILD ?= build
TOP_BUILD ?= $(BUILD)/top
TOP_DEFINES ?=
JOBS ?= $(shell nproc)
TOP_JOBS ?= 2
TOP_SEEDS ?= 1
VERILATOR ?= verilator
PYTHON ?= python3
TSHARK ?= tshark

# Message counts of the feeds generated at test time; measure runs the specification's count
THROUGHPUT_MESSAGES ?= 10000
LOAD_MESSAGES ?= 8000
START_MESSAGES ?= 4000
PACKETIZED_ABORT_MESSAGES ?= 4000
RECOVERY_MESSAGES ?= 16000
MEASURE_MESSAGES ?= 100000
MEASURE_SEEDS ?= 1 2 3

TOP_TESTS := top_one_port top_four_ports_ab top_ab_overlap top_fill_before_expiry \
  top_gap_replay_off top_venue_clear top_sink_held top_gap_sink_held top_fcs_early top_fcs_mid \
  top_fcs_last top_rx_reset top_core_reset top_session_skew top_replay_epoch top_throughput \
  top_latency top_recovery top_chan_state top_fill_rehole top_replay_cut
TOP_TESTS += top_arb_modes top_templates top_ticker_keys top_output_modes top_header_errors \
  top_truncated_frame top_match_live top_book_window
MEASURE_TESTS := top_throughput top_latency top_recovery top_throughput_offsets
TOP_TESTS += top_replay_on top_replay_timeout top_replay_refresh top_replay_truncated \
  top_session_sweep top_gap_merge top_abort_replay top_host_regs top_random_recovery
TOP_TESTS += top_ce_reuse_extends_record top_ce_recovered_then_merge top_ce_replay_two_flips
TOP_TESTS += top_session_start_all top_first_abort_before top_first_abort_after \
  top_skew_packetized top_throughput_offsets top_cfg_change top_latency_release top_latency_replay
TOP_TESTS += top_ticker_hitless top_venue_burst top_replay_cut_record_28 top_packetized_rate
TOP_TESTS += top_review_25 top_review_26 top_review_27 top_review_29
TOP_TESTS += top_hole_burst
TOP_TESTS += top_replay_merge_owner top_provisional_filled top_table_unknown_op top_heartbeat_fcs \
  top_reset_cut_header top_restart_below_first top_lagging_session top_malformed_first \
  top_replaced_start top_reserve_fill_count top_held_session_resume

# Tests of the reduced build run from a build of their own in $(TOP_BUILD)/reduced
TOP_REDUCED_TESTS := top_reduced_book_read top_reduced_match_insert top_reduced_packetized_abort

CASES_DIR := dv/tests/cases
LOAD_DIR = $(TOP_BUILD)/cases/seed$(1)

RTL_F := -f rtl/hfh_lib.f -f rtl/macros/sim/macros.f $(foreach f,$(wildcard rtl/*/*.f),-f $(f)) \
  -f rtl/hfh_top.f

# The record and event ports are m_rec_* and m_evt_* unless the top names them rec_* and evt_*
TOP_NAMES := $(if $(wildcard rtl/hfh_top.sv),$(if $(shell grep -l 'm_rec_tdata' rtl/hfh_top.sv),,+define+HFH_TOP_SHORT_NAMES))

TOP_VFLAGS := --binary --timing --assert +define+HFH_ASSERT --timescale 1ps/1ps -Wno-fatal -Wno-DECLFILENAME \
  rtl/lint.vlt -j $(JOBS) --x-assign unique --x-initial unique -O2 -CFLAGS -O1 \
  -CFLAGS -march=x86-64 $(TOP_NAMES) $(TOP_DEFINES)

TOP_FILES ?= -f dv/top/files.f

TOP_SOURCES := $(wildcard dv/top/*.sv dv/top/*.svh dv/top/files.f rtl/*.sv rtl/*.f rtl/*/*.sv \
  rtl/*/*.f rtl/macros/sim/*.sv rtl/macros/sim/*.f)

.PHONY: top-tests top-run top-one top-build top-cases top-pcap-check measure top-list \
  top-reduced

top-list:
	@echo $(TOP_TESTS)

# The suite needs the top. Until rtl/hfh_top.f exists it is skipped, and fails only when
# TOP_REQUIRED=1.
top-tests:
	@if [ ! -f rtl/hfh_top.f ]; then \
	  echo "top-tests: rtl/hfh_top.f does not exist, so the top is not built and no top-level test ran"; \
	  [ "$(TOP_REQUIRED)" != 1 ]; \
	else \
	  $(MAKE) --no-print-directory -f dv/top/top.mk top-run TESTS="$(TOP_TESTS)"; status=$$?; \
	  $(MAKE) --no-print-directory -f dv/top/top.mk top-reduced || status=1; \
	  cat $(TOP_BUILD)/reduced/logs/failed >> $(TOP_BUILD)/logs/failed 2>/dev/null; \
	  exit $$status; \
	fi

top-reduced:
	@$(MAKE) --no-print-directory -f dv/top/top.mk top-run TESTS="$(TOP_REDUCED_TESTS)" \
	  TOP_BUILD=$(TOP_BUILD)/reduced TOP_DEFINES=+define+HFH_REDUCED \
	  LOAD_FEEDS="$(REDUCED_LOAD_FEEDS)" PCAP_DIRECTED=

measure:
	@$(MAKE) --no-print-directory -f dv/top/top.mk top-run TESTS="$(MEASURE_TESTS)" \
	  TOP_SEEDS="$(MEASURE_SEEDS)" THROUGHPUT_MESSAGES=$(MEASURE_MESSAGES)

# BUILD

top-build: $(TOP_BUILD)/sim

$(TOP_BUILD)/sim: $(TOP_SOURCES)
	@mkdir -p $(TOP_BUILD)
	@echo "top: building tb_top"
	@$(VERILATOR) $(TOP_VFLAGS) $(RTL_F) $(TOP_FILES) --top-module tb_top \
	  -Mdir $(TOP_BUILD)/obj -o ../sim > $(TOP_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/build.log; exit 1; }

# TEST INPUTS
# Directed feeds are committed in dv/tests/cases; the load feeds are written per seed here, as
# name:messages.

LOAD_FEEDS ?= load_full:$(THROUGHPUT_MESSAGES) load_latency:$(LOAD_MESSAGES) \
  load_held:$(LOAD_MESSAGES) load_gap_held:$(LOAD_MESSAGES) load_half:$(RECOVERY_MESSAGES) \
  load_offsets:$(THROUGHPUT_MESSAGES) load_start_all:$(START_MESSAGES) \
  load_release:$(LOAD_MESSAGES) load_replay:$(LOAD_MESSAGES) load_packetized:$(LOAD_MESSAGES) \
  load_refill:$(LOAD_MESSAGES) load_abort_release:$(LOAD_MESSAGES) load_lockstep:$(LOAD_MESSAGES)
REDUCED_LOAD_FEEDS := load_packetized_abort:$(PACKETIZED_ABORT_MESSAGES)

top-cases:
	@for seed in $(TOP_SEEDS); do \
	  dir=$(TOP_BUILD)/cases/seed$$seed; mkdir -p $$dir; \
	  for item in $(LOAD_FEEDS); do \
	    name=$${item%%:*}; count=$${item##*:}; stamp=$$dir/$$name.$$count.stamp; \
	    if [ ! -f $$stamp ] || [ dv/tests/gen/gen_feed.py -nt $$stamp ]; then \
	      $(PYTHON) dv/tests/gen/gen_feed.py --out $$dir --seed $$seed --messages $$count $$name \
	        || exit 1; \
	      rm -f $$dir/$$name.*.stamp; touch $$stamp; \
	    fi; \
	  done; \
	done

# Feeds that are malformed on purpose, with the reason
# header_errors_p2: bad IPv4 checksum, version, IHL, lengths and a runt, for the header drop counts
PCAP_MALFORMED := $(CASES_DIR)/header_errors_p2.pcap

# tshark must find no malformed packet and no bad IPv4 checksum in any other feed. The reduced
# run checks only its own load feeds, because the full run has checked the directed ones.
PCAP_DIRECTED ?= $(filter-out $(PCAP_MALFORMED),$(wildcard $(CASES_DIR)/*.pcap))

top-pcap-check: top-cases
	@command -v $(TSHARK) >/dev/null || { echo "top-pcap-check: tshark is not installed"; exit 1; }
	@for file in $(PCAP_DIRECTED) $(foreach s,$(TOP_SEEDS),$(call LOAD_DIR,$(s))/*.pcap); do \
	  report=$$($(TSHARK) -r $$file -o ip.check_checksum:TRUE \
	    -Y '_ws.malformed || _ws.expert.severity == error' 2>&1) \
	    || { echo "tshark could not read $$file"; exit 1; }; \
	  report=$$(echo "$$report" | grep -v 'Running as user' | sed '/^$$/d'); \
	  if [ -n "$$report" ]; then echo "tshark: $$file is malformed:"; echo "$$report" | head; exit 1; fi; \
	done
	@echo "top-pcap-check: every pcap is well formed"

# RUNS

TOP_PCAP_CHECK ?= top-pcap-check

top-run: top-build $(TOP_PCAP_CHECK)
	@mkdir -p $(TOP_BUILD)/logs
	@rm -f $(TOP_BUILD)/logs/failed
	@printf '%s\n' $(foreach t,$(TESTS),$(foreach s,$(TOP_SEEDS),$(t):$(s))) | \
	  xargs -P $(TOP_JOBS) -I{} bash -c 'item={}; \
	    $(MAKE) --no-print-directory -f dv/top/top.mk top-one TEST=$${item%%:*} SEED=$${item##*:} \
	      THROUGHPUT_MESSAGES=$(THROUGHPUT_MESSAGES) || echo {} >> $(TOP_BUILD)/logs/failed'
	@if [ -f $(TOP_BUILD)/logs/failed ]; then \
	  echo "top-tests: FAIL ($$(sort $(TOP_BUILD)/logs/failed | tr '\n' ' '))"; exit 1; fi
	@echo "top-tests: PASS"

top-one:
	@log=$(TOP_BUILD)/logs/$(TEST).seed$(SEED).log; \
	$(TOP_BUILD)/sim +test=$(TEST) +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +cases=$(CASES_DIR) +load_cases=$(call LOAD_DIR,$(SEED)) +messages=$(THROUGHPUT_MESSAGES) \
	  > $$log 2>&1; rc=$$?; \
	result=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	if [ $$rc -eq 0 ] && [ "$${result%% *}" = PASS ]; then echo "$$result"; \
	else echo "$${result:-FAIL $(TEST) seed $(SEED): no result line} (see $$log)"; tail -15 $$log; exit 1; fi
