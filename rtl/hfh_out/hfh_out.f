rtl/hfh_out/hfh_out_dirty.sv
rtl/hfh_out/hfh_out_records.sv
rtl/hfh_out/hfh_out.sv
