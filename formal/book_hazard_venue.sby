[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -D BOOK_HAZARD_VENUE_ONLY hfh_ram_pkg.sv hfh_pkg.sv hfh_ram_macro.sv hfh_ram_grid.sv hfh_ram_sp.sv hfh_book_pkg.sv hfh_book_epoch.sv hfh_book_owner.sv hfh_book_merge.sv hfh_book_tree.sv hfh_book_hazard.sv hfh_book.sv book_hazard_check.sv --top book_hazard_check
prep -top book_hazard_check
cutpoint w:u_book.states_next w:u_book.write_bid w:u_book.write_ask w:u_book.write_mask
memory_map
opt -fast

[files]
rtl/lib/hfh_ram_pkg.sv
rtl/hfh_pkg.sv
rtl/lib/hfh_ram_macro.sv
rtl/lib/hfh_ram_grid.sv
rtl/lib/hfh_ram_sp.sv
rtl/hfh_book/hfh_book_pkg.sv
rtl/hfh_book/hfh_book_epoch.sv
rtl/hfh_book/hfh_book_owner.sv
rtl/hfh_book/hfh_book_merge.sv
rtl/hfh_book/hfh_book_tree.sv
rtl/hfh_book/hfh_book_hazard.sv
rtl/hfh_book/hfh_book.sv
formal/book_hazard_check.sv
