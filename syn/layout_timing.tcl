# Worst setup and hold slack of a routed layout at one corner (OpenSTA)

foreach lib $::env(FMG_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FMG_NETLIST)
link_design $::env(FMG_TOP)
read_sdc $::env(FMG_SDC)
read_spef $::env(FMG_SPEF)

report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
