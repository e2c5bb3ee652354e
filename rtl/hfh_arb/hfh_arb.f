rtl/hfh_arb/hfh_arb_pkg.sv
rtl/hfh_arb/hfh_arb_port.sv
rtl/hfh_arb/hfh_arb_replay.sv
rtl/hfh_arb/hfh_arb_engine.sv
rtl/hfh_arb/hfh_arb_buffer.sv
rtl/hfh_arb/hfh_arb_merge.sv
rtl/hfh_arb/hfh_arb.sv
