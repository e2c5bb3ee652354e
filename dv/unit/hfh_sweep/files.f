dv/unit/hfh_sweep/tb_hfh_sweep.sv
