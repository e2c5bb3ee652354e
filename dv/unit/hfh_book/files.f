-f rtl/hfh_sweep/hfh_sweep.f
dv/unit/hfh_book/tb_hfh_book.sv
