dv/unit/hfh_chan/tb_hfh_chan.sv
