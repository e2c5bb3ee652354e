rtl/hfh_arb/hfh_arb_pkg.sv
rtl/hfh_arb/hfh_arb_port.sv
rtl/hfh_arb/hfh_arb_replay.sv
rtl/hfh_arb/hfh_arb_rules.sv
rtl/hfh_arb/hfh_arb_engine_issue.sv
rtl/hfh_arb/hfh_arb_engine_compare.sv
rtl/hfh_arb/hfh_arb_engine_events.sv
rtl/hfh_arb/hfh_arb_engine.sv
rtl/hfh_arb/hfh_arb_pages.sv
rtl/hfh_arb/hfh_arb_writer.sv
rtl/hfh_arb/hfh_arb_reader.sv
rtl/hfh_arb/hfh_arb_buffer.sv
rtl/hfh_arb/hfh_arb_merge.sv
rtl/hfh_arb/hfh_arb.sv
