# Power grid of a parent of blocks

source $::env(SCRIPTS_DIR)/util.tcl

# Global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid
# The platform's grid for a parent of blocks, with the core ring on M5 and M6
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

# Split the macros into blocks and memory macros
# A block brings its own grid up to M5, which the parent meets on M6. A
# fakeram or fakeregfile macro has its supply pins on M4, which the platform's
# grid for a parent leaves unconnected, so those macros get the M4 to M5 grid
# that the platform gives macros in a flat layout.
set block_names {}
set memory_names {}
foreach macro [find_macros] {
  set master_name [[$macro getMaster] getName]
  if { [string match {fake*} $master_name] } {
    dict set memory_names $master_name 1
  } else {
    dict set block_names $master_name 1
  }
}

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)

# Block grid
if { [dict size $block_names] > 0 } {
  define_pdn_grid -macro -cells [dict keys $block_names] \
    -halo "$halo_x $halo_y $halo_x $halo_y" \
    -voltage_domains {CORE} -name {BlockGrid}
  add_pdn_connect -grid {BlockGrid} -layers {M5 M6}
}

# Memory macro grid
if { [dict size $memory_names] > 0 } {
  define_pdn_grid -macro -cells [dict keys $memory_names] \
    -halo {2.0 2.0 2.0 2.0} -voltage_domains {CORE} -name {MemoryGrid}
  add_pdn_connect -grid {MemoryGrid} -layers {M4 M5}
}
