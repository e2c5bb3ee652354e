dv/unit/hfh_arb/arb_tb_pkg.sv
dv/unit/hfh_arb/arb_port_bfm.sv
dv/unit/hfh_arb/arb_split_model.sv
dv/unit/hfh_arb/arb_gap_model.sv
dv/unit/hfh_arb/arb_port_probe.sv
+incdir+dv/unit/hfh_arb
dv/unit/hfh_arb/tb_hfh_arb.sv
