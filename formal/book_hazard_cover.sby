[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang hfh_ram_pkg.sv hfh_pkg.sv hfh_ram_macro.sv hfh_ram_grid.sv hfh_ram_sp.sv hfh_book_pkg.sv hfh_book_epoch.sv hfh_book_owner.sv hfh_book_merge.sv hfh_book_tree.sv hfh_book_hazard.sv hfh_book.sv book_hazard_check.sv --top book_hazard_check
prep -top book_hazard_check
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
