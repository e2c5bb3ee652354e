[options]
mode bmc
depth 10
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL hfh_pkg.sv hfh_arb_pkg.sv hfh_arb_rules_decide.sv hfh_arb_rules_end.sv hfh_arb_rules.sv seq_once_rules.sv --top seq_once_rules
prep -top seq_once_rules
opt -fast

[files]
rtl/hfh_pkg.sv
rtl/hfh_arb/hfh_arb_pkg.sv
rtl/hfh_arb/hfh_arb_rules_decide.sv
rtl/hfh_arb/hfh_arb_rules_end.sv
rtl/hfh_arb/hfh_arb_rules.sv
formal/seq_once_rules.sv
