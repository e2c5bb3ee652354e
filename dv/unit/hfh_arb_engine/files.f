rtl/hfh_arb/hfh_arb_pkg.sv
rtl/hfh_arb/hfh_arb_rules.sv
rtl/hfh_arb/hfh_arb_engine_issue.sv
rtl/hfh_arb/hfh_arb_engine_compare.sv
rtl/hfh_arb/hfh_arb_engine_events.sv
rtl/hfh_arb/hfh_arb_engine.sv
dv/unit/hfh_arb_engine/tb_hfh_arb_engine.sv
