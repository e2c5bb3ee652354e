`verilator_config
// Package constants and helpers are shared by every unit, so a unit built alone leaves most unused
lint_off -rule UNUSEDPARAM -file "*rtl/hfh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lib/hfh_ram_pkg.sv"
// Macro kinds are small enumerations passed as 32-bit integers
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/hfh_ram_pkg.sv"
// Assertions disable on the reset level, which Verilator counts as a synchronous use of the async reset
lint_off -rule SYNCASYNCNET
