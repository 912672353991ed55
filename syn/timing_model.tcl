# Liberty timing model of a laid-out unit at each corner, for make sta-top

# Routed unit, when run by make timing-model rather than the flow's final step
if {[info exists ::env(UNIT_ODB)]} {
  source $::env(SCRIPTS_DIR)/util.tcl
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  read_db $::env(UNIT_ODB)
  read_sdc $::env(UNIT_SDC)
  if {[file exists $::env(UNIT_SPEF)]} {
    read_spef $::env(UNIT_SPEF)
  } else {
    puts "timing model: no $::env(UNIT_SPEF), wires estimated from global routing"
    estimate_parasitics -global_routing
  }
}

set model_dir [expr {[info exists ::env(MODEL_DIR)] ? $::env(MODEL_DIR) : $::env(RESULTS_DIR)}]
set unit [current_design]
file mkdir $model_dir

# The model takes the unit's clock tree into its arcs, as the flow's own
# abstract step does, and the source latency is cleared so that the top does
# not count it twice.
set_propagated_clock [all_clocks]
set_clock_latency -source 0 [all_clocks]

foreach corner $::env(CORNERS) {
  write_timing_model -scene $corner -library_name ${unit}_$corner -cell_name $unit \
    [file join $model_dir ${unit}_$corner.lib]
}
