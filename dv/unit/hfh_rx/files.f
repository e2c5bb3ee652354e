dv/unit/hfh_rx/tb_hfh_rx.sv
