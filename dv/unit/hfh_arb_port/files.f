rtl/hfh_arb/hfh_arb_pkg.sv
rtl/hfh_arb/hfh_arb_port.sv
dv/unit/hfh_arb_port/tb_hfh_arb_port.sv
