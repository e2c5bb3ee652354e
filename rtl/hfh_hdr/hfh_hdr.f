rtl/hfh_hdr/hfh_hdr.sv
