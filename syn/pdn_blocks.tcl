# Supply grid of a unit around its blocks

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Rails, a ring and stripes for the standard cells
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Sort the macros into RAMs and blocks
set rams {}
set blocks {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match fake* [$master getName]]} {
    lappend rams [$master getName]
  } else {
    lappend blocks [$master getName]
  }
}
set halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"

# Reach the blocks' M5 supply from the M6 stripes above them
if {$blocks ne ""} {
  define_pdn_grid -macro -cells [lsort -unique $blocks] -halo $halo \
    -voltage_domains {CORE} -name {blocks}
  add_pdn_connect -grid {blocks} -layers {M5 M6}
}

# Reach the RAMs' M4 supply from the M5 stripes
if {$rams ne ""} {
  define_pdn_grid -macro -cells [lsort -unique $rams] -halo $halo \
    -voltage_domains {CORE} -name {rams}
  add_pdn_connect -grid {rams} -layers {M4 M5}
}
