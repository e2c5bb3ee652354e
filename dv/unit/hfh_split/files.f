dv/unit/hfh_split/tb_hfh_split.sv
