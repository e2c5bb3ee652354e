dv/unit/hfh_fifo/tb_hfh_fifo.sv
