rtl/hfh_csr/hfh_stats_pkg.sv
rtl/hfh_csr/hfh_csr_bank.sv
rtl/hfh_csr/hfh_csr_stats.sv
rtl/hfh_csr/hfh_csr.sv
