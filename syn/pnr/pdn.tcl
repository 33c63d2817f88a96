# =============================================================================
# pdn.tcl : power grid of the cells and the SRAM macros
# =============================================================================

source $::env(PLATFORM_DIR)/pdn.tcl

# =============================================================================
# SRAM macros
# =============================================================================

# Supply pins
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

set sram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend sram_masters [$master getName]
  }
}
set sram_masters [lsort -unique $sram_masters]

# The macro pins are Metal4 columns, so Metal5 stripes cross them and meet
# the TopMetal1 stripes of the cell grid.
if {[llength $sram_masters] > 0} {
  define_pdn_grid -macro -name {sram} -cells $sram_masters -voltage_domains {CORE} \
    -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.200} -pitch {15.000} -offset {5.000}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
