# Unit black boxes of the split synthesis
#
# slang refuses to black-box a module with type parameters, so we elaborate
# the whole subtree and empty each unit afterwards. The unit is renamed to
# its source name, the top name of its own run, and its ports are written
# out for the netlist join to compare.

set interfaces {}
foreach unit $::env(UNIT_BLACKBOXES) {
  set modules [string trim [tee -q -s result.string select -list-mod "=${unit}\$*"]]
  if { [llength $modules] != 1 } {
    error "unit $unit: expected one elaborated module, found [llength $modules]"
  }
  set module [lindex $modules 0]
  blackbox =$module
  copy $module $unit
  chtype -map $module $unit
  delete =$module
  # keep_hierarchy -min_cost needs a cost on every black box. The unit is
  # kept apart anyway, so its cost here does not matter.
  setattr -mod -set gate_cost_equivalent 1 =$unit
  lappend interfaces =$unit
}
hierarchy -check -top $::env(DESIGN_NAME)
select {*}$interfaces
write_verilog -blackboxes -selected -noattr $::env(RESULTS_DIR)/1_1_unit_ports.v
select -clear
