dv/unit/hfh_fld/tb_hfh_fld.sv
