dv/unit/hfh_gap/tb_hfh_gap.sv
