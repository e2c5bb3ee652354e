rtl/hfh_chan/hfh_chan.sv
