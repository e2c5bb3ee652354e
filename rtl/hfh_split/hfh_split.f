rtl/hfh_split/hfh_split_pkg.sv
rtl/hfh_split/hfh_split_scan.sv
rtl/hfh_split/hfh_split_frame.sv
rtl/hfh_split/hfh_split_pack.sv
rtl/hfh_split/hfh_split.sv
