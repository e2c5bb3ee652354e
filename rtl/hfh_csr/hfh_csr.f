rtl/hfh_csr/hfh_csr_stats.sv
rtl/hfh_csr/hfh_csr.sv
