# Power grid of the cells and the memory macros

# Connect the cells and the macros
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Build the core grid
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

# Strap the macros
# The macros bring VDD!, VDDARRAY! and VSS! up as Metal4 columns. Horizontal Metal5 stripes
# cross every column and reach the TopMetal1 stripes of the core grid above them.
set macro_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macro_masters [$master getName]
  }
}
set macro_masters [lsort -unique $macro_masters]
if {[llength $macro_masters] > 0} {
  define_pdn_grid -macro -cells $macro_masters -name {macro} -grid_over_boundary \
    -voltage_domains {CORE} -halo {2.0 2.0}
  add_pdn_stripe -grid {macro} -layer {Metal5} -width {2.200} -pitch {15.12} -offset {5.0}
  add_pdn_connect -grid {macro} -layers {Metal4 Metal5}
  add_pdn_connect -grid {macro} -layers {Metal5 TopMetal1}
}

cut_rows
