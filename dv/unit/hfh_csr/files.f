dv/unit/hfh_csr/tb_hfh_csr.sv
