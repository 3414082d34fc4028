# standard cells, and the macros' periphery and array supplies
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VDD} -pin_pattern {^VDD!$}
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}
add_global_connection -net {VSS} -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# standard cell grid
# A child's grid stops at TopMetal1, so that the TopMetal2 stripes of its
# parent can cross it and drop onto its TopMetal1 stripes.
set is_child [expr {[info exists ::env(PNR_IS_CHILD)] && $::env(PNR_IS_CHILD)}]
if {$is_child} {
  define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1}
  add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins
  add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600}
  add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
} else {
  define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
  add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
    -core_offsets {4.5} -connect_to_pads
  add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins \
    -extend_to_core_ring
  add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
    -extend_to_core_ring
  add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
    -extend_to_core_ring
  add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
  add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}
}

# macro grid: the supply pins are vertical Metal4 bars, so horizontal Metal5
# stripes pick them up and TopMetal1 joins the stripes to the core grid
set child_modules {}
if {[info exists ::env(PNR_CHILD_MODULES)]} {
  set child_modules $::env(PNR_CHILD_MODULES)
}
set sram_masters {}
set child_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[lsearch -exact $child_modules [$master getName]] >= 0} {
    lappend child_masters [$master getName]
  } else {
    lappend sram_masters [$master getName]
  }
}
if {[llength $sram_masters] > 0} {
  define_pdn_grid -name {macro} -voltage_domains {CORE} -macro -halo {2 2} \
    -cells [lsort -unique $sram_masters]
  add_pdn_stripe -grid {macro} -layer {Metal5} -width {2.0} -pitch {10.0} -offset {3.0}
  add_pdn_connect -grid {macro} -layers {Metal4 Metal5}
  add_pdn_connect -grid {macro} -layers {Metal5 TopMetal1}
}

# hardened children: the core grid's TopMetal2 stripes cross each child and
# connect to its TopMetal1 stripes
if {[llength $child_masters] > 0} {
  define_pdn_grid -name {child} -voltage_domains {CORE} -macro -halo {2 2} \
    -cells [lsort -unique $child_masters]
  add_pdn_connect -grid {child} -layers {TopMetal1 TopMetal2}
}
