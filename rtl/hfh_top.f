rtl/hfh_top.sv
