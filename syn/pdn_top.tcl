add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELL GRID
define_pdn_grid -name {core} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.3}
add_pdn_stripe -grid {core} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {core} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {1.0}
add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}
add_pdn_connect -grid {core} -layers {M6 M7}

# HARD BLOCKS
# A block owns M1 to M6 and has its grid pins on M6, so the M7 stripes of the
# assembly cross it and drop onto those pins.
set blocks {}
set regfiles {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "BLOCK"} continue
  if {[string match fakeregfile_* [$master getName]]} {
    dict set regfiles [$master getName] 1
  } else {
    dict set blocks [$master getName] 1
  }
}
if {[dict size $blocks] > 0} {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells [dict keys $blocks] \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {blocks} -layers {M6 M7}
}

# REGISTER FILES
if {[dict size $regfiles] > 0} {
  define_pdn_grid -name {regfiles} -voltage_domains {CORE} -macro -cells [dict keys $regfiles] \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {regfiles} -layers {M4 M5}
}
