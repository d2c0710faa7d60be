source $::env(PLATFORM_DIR)/pdn.tcl

# sram macros
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} { lappend macros $inst }
}

if {[llength $macros] > 0} {
  add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
  add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
  add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
  global_connect

  define_pdn_grid -macro -default -name {macro} -voltage_domains {CORE} \
    -halo {1.0 1.0 1.0 1.0} -grid_over_boundary
  add_pdn_stripe -grid {macro} -layer {Metal5} -width {2.0} -pitch {20.0} -offset {5.0}
  add_pdn_connect -grid {macro} -layers {Metal4 Metal5}
  add_pdn_connect -grid {macro} -layers {Metal5 TopMetal1}
}
