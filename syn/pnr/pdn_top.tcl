# ============================================================================
# pdn_top.tcl : power grid of the small top over its hard macros
# ============================================================================

# ----------------------------------------------------------------------------
# Nets
# ----------------------------------------------------------------------------
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ----------------------------------------------------------------------------
# Core grid
# ----------------------------------------------------------------------------
# The GCM and key store blocks are routed up to M6 and carry their grid as
# M6 pins, so M7 stripes cross them and drop onto those pins.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------
set block_cells {}
set ram_cells {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match spk_* [$master getName]]} {
    lappend block_cells [$master getName]
  } else {
    lappend ram_cells [$master getName]
  }
}

if {[llength $block_cells] > 0} {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells [lsort -unique $block_cells] \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {blocks} -layers {M6 M7}
}

# RAM macros take their pins on M4, as in the platform's own grid
if {[llength $ram_cells] > 0} {
  define_pdn_grid -name {rams} -voltage_domains {CORE} -macro -cells [lsort -unique $ram_cells] \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {rams} -layers {M4 M5}
}
