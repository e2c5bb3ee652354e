dv/unit/hfh_hdr/tb_hfh_hdr.sv
