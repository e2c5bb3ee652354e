rtl/hfh_rx/hfh_rx.sv
