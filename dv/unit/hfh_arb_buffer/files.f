+define+HFH_RAM_NO_HOLD
rtl/hfh_arb/hfh_arb_pkg.sv
rtl/hfh_arb/hfh_arb_pages.sv
rtl/hfh_arb/hfh_arb_writer.sv
rtl/hfh_arb/hfh_arb_reader.sv
rtl/hfh_arb/hfh_arb_buffer.sv
dv/unit/hfh_arb_buffer/tb_hfh_arb_buffer.sv
