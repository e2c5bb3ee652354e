rtl/hfh_arb/hfh_arb_pkg.sv
rtl/hfh_arb/hfh_arb_walker.sv
rtl/hfh_arb/hfh_arb_stage.sv
rtl/hfh_arb/hfh_arb_trim.sv
rtl/hfh_arb/hfh_arb_port.sv
rtl/hfh_arb/hfh_arb_replay.sv
rtl/hfh_arb/hfh_arb_rules_decide.sv
rtl/hfh_arb/hfh_arb_rules_end.sv
rtl/hfh_arb/hfh_arb_rules.sv
rtl/hfh_arb/hfh_arb_engine.sv
rtl/hfh_arb/hfh_arb_release.sv
rtl/hfh_arb/hfh_arb_buffer.sv
rtl/hfh_arb/hfh_arb_merge.sv
rtl/hfh_arb/hfh_arb.sv
