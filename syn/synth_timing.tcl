# Timing of the synthesized netlist at one corner (OpenSTA)

foreach lib $::env(FMG_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FMG_NETLIST)
link_design $::env(FMG_TOP)
read_sdc $::env(FMG_SDC)

# The reset tree has no buffers before placement, so we time data pins only
set sta_recovery_removal_checks_enabled 0

set report_dir $::env(FMG_REPORT_DIR)
set corner $::env(FMG_CORNER)

# Setup at the slow corner
if {$corner eq "WC"} {
  report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -fields {fanout} -digits 1 > $report_dir/worst_paths.rpt
  report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
    -format end -digits 1 > $report_dir/setup_endpoints.rpt
  report_worst_slack -max -digits 1 > $report_dir/timing_setup.txt
  report_tns -max -digits 1 >> $report_dir/timing_setup.txt
}

# Hold at the fast corner
if {$corner eq "BC"} {
  report_checks -path_delay min -group_path_count 20 -digits 1 > $report_dir/hold_paths.rpt
  report_checks -path_delay min -group_path_count 100000 -endpoint_path_count 1 \
    -format end -digits 1 > $report_dir/hold_endpoints.rpt
  report_worst_slack -min -digits 1 > $report_dir/timing_hold.txt
}
