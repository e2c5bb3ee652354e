rtl/lib/hfh_ram_pkg.sv
rtl/hfh_pkg.sv
rtl/lib/hfh_sync.sv
rtl/lib/hfh_reset_sync.sv
rtl/lib/hfh_ram_rf.sv
rtl/lib/hfh_fifo.sv
rtl/lib/hfh_ram_macro.sv
rtl/lib/hfh_ram_grid.sv
rtl/lib/hfh_ram_sp.sv
