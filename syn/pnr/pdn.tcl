# ==============================================================================
# pdn.tcl
# Core and SRAM macro power grid
# ==============================================================================

source $::env(PLATFORM_DIR)/pdn.tcl

# macro supplies
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# macro grid
# The macros bring their supplies up to Metal4 only, so Metal5 stripes cross
# them and take the supplies on to the core grid's TopMetal1.
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
  }
}

if {$macro_count > 0} {
  define_pdn_grid -macro -default -name macro -voltage_domains {CORE} \
    -halo {2 2} -starts_with POWER -grid_over_boundary
  add_pdn_stripe -grid macro -layer Metal5 -width 2.0 -spacing 2.0 -pitch 20.0 -offset 5.0
  add_pdn_connect -grid macro -layers {Metal4 Metal5}
  add_pdn_connect -grid macro -layers {Metal5 TopMetal1}
}
