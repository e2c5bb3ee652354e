dv/unit/hfh_sym/tb_hfh_sym.sv
