# Worst slack of each check of a routed layout at one corner (OpenSTA)

foreach lib $::env(FMG_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FMG_NETLIST)
link_design $::env(FMG_TOP)
read_sdc $::env(FMG_SDC)
read_spef $::env(FMG_SPEF)

# Recovery and removal are checked on every asynchronous clear the SDC times
set sta_recovery_removal_checks_enabled 1

# Worst path of each path group, kept by check. Recovery and removal go to
# the asynchronous group, and every other check counts as setup or hold.
set worst [dict create]
foreach delay {max min} {
  foreach path_end [find_timing_paths -path_delay $delay -group_path_count 1 -endpoint_path_count 1] {
    set role [$path_end check_role]
    if {$role ni {recovery removal}} {
      set role [expr {$delay eq "max" ? "setup" : "hold"}]
    }
    set slack [sta::time_sta_ui [$path_end slack]]
    if {![dict exists $worst $role] || $slack < [lindex [dict get $worst $role] 0]} {
      dict set worst $role [list $slack [get_full_name [$path_end pin]]]
    }
  }
}

# One line a check, and none where no path was timed
puts "asynchronous pins [llength [all_registers -async_pins]]"
foreach role {setup hold recovery removal} {
  if {[dict exists $worst $role]} {
    lassign [dict get $worst $role] slack pin
    puts [format "worst slack %s %.1f at %s" $role $slack $pin]
  } else {
    puts "worst slack $role none"
  }
}
