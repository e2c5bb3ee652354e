rtl/hfh_sym/hfh_sym_hash.sv
rtl/hfh_sym/hfh_sym_ticker.sv
rtl/hfh_sym/hfh_sym.sv
