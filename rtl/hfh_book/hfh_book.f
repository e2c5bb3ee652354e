rtl/hfh_book/hfh_book_pkg.sv
rtl/hfh_book/hfh_book_epoch.sv
rtl/hfh_book/hfh_book_owner.sv
rtl/hfh_book/hfh_book_merge.sv
rtl/hfh_book/hfh_book_tree.sv
rtl/hfh_book/hfh_book_hazard.sv
rtl/hfh_book/hfh_book.sv
