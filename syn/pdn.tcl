# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELL GRID
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# MACRO GRIDS
# A macro narrower than the core grid's M5 pitch (fakeram_512x8 is 4.18 um wide) can fall between
# two straps and get no via, so each macro carries M5 straps of its own at a finer pitch.
foreach {name orients} {1 {R0 R180 MX MY} 2 {R90 R270 MXR90 MYR90}} {
  define_pdn_grid -name "CORE_macro_grid_$name" -voltage_domains {CORE} -macro \
    -orient $orients -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_stripe -grid "CORE_macro_grid_$name" -layer {M5} -width {0.12} -spacing {0.072} \
    -pitch {2.16} -offset {1.0}
  add_pdn_connect -grid "CORE_macro_grid_$name" -layers {M4 M5}
  add_pdn_connect -grid "CORE_macro_grid_$name" -layers {M5 M6}
}
