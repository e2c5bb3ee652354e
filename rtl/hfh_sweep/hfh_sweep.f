rtl/hfh_sweep/hfh_sweep.sv
