# Power grid of a unit or of kt_top. The standard cells take the platform's grid. The SRAM
# macros bring VDD!, VDDARRAY! and VSS! up on Metal4, and Metal5 stripes across each macro join
# them to the TopMetal1 stripes of that grid.

source $::env(PLATFORM_DIR)/pdn.tcl

# SRAM supplies
add_global_connection -net {VDD} -pin_pattern {^VDD!$}
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$}
add_global_connection -net {VSS} -pin_pattern {^VSS!$}
global_connect

# SRAM macros, where the design has any
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
if {[llength $macros] > 0} {
  define_pdn_grid -macro -default -name {sram} -voltage_domains {CORE} -halo {1.0 1.0} \
    -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.200} -pitch {20.0} -offset {10.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
