rtl/hfh_gap/hfh_gap_pkg.sv
rtl/hfh_gap/hfh_gap_cfg.sv
rtl/hfh_gap/hfh_gap_timer.sv
rtl/hfh_gap/hfh_gap_tokens.sv
rtl/hfh_gap/hfh_gap_events.sv
rtl/hfh_gap/hfh_gap_engine.sv
rtl/hfh_gap/hfh_gap_replay.sv
rtl/hfh_gap/hfh_gap.sv
