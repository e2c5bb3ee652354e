[options]
mode cover
depth 22
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL hfh_ram_pkg.sv hfh_pkg.sv hfh_ram_macro.sv hfh_ram_grid.sv hfh_ram_sp.sv hfh_ram_rf.sv hfh_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv hfh_arb_pkg.sv hfh_arb_rules.sv hfh_arb_engine_issue.sv hfh_arb_engine_compare.sv hfh_arb_engine_events.sv hfh_arb_engine.sv seq_once_engine.sv --top seq_once_engine -G QUIET_BOUND=12
prep -top seq_once_engine
memory_map
opt -fast

[files]
rtl/lib/hfh_ram_pkg.sv
rtl/hfh_pkg.sv
rtl/lib/hfh_ram_macro.sv
rtl/lib/hfh_ram_grid.sv
rtl/lib/hfh_ram_sp.sv
rtl/lib/hfh_ram_rf.sv
rtl/macros/sim/hfh_fakeregfile_model.sv
rtl/macros/sim/fakeregfile_32x46.sv
rtl/macros/sim/fakeregfile_64x64.sv
rtl/macros/sim/fakeregfile_128x64.sv
rtl/hfh_arb/hfh_arb_pkg.sv
rtl/hfh_arb/hfh_arb_rules.sv
rtl/hfh_arb/hfh_arb_engine_issue.sv
rtl/hfh_arb/hfh_arb_engine_compare.sv
rtl/hfh_arb/hfh_arb_engine_events.sv
rtl/hfh_arb/hfh_arb_engine.sv
formal/seq_once_engine.sv
