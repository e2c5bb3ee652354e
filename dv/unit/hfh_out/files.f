dv/unit/hfh_out/tb_hfh_out.sv
