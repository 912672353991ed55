# Slow-corner libraries, the netlist in ODB and the constraints in SDC, for the timing scripts

set platform $env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
foreach lib [glob $platform/lib/NLDM/fakeram7_*.lib] {
  read_liberty $lib
}
read_db $env(ODB)
read_sdc $env(SDC)
set_false_path -from [get_cells -hier *u_reset_sync*]
