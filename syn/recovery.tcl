# =============================================================================
# recovery.tcl
# Recovery and removal slack after layout
# =============================================================================

# The flow's own reports merge recovery into setup and removal into hold, so
# this hook of the final report (POST_FINAL_REPORT_TCL) writes them apart.
# It runs after extraction, with the reset tree as built.
set sta_recovery_removal_checks_enabled 1

set report [open $::env(REPORTS_DIR)/6_recovery.rpt w]
foreach {check delay corner} {recovery max WC removal min BC} {
  set path_end [lindex [find_timing_paths -path_delay $delay -corner $corner \
                          -path_group asynchronous -group_path_count 1] 0]
  if {$path_end == {}} {
    puts $report [format "%-10s %-3s none" $check $corner]
    continue
  }
  puts $report [format "%-10s %-3s %.1f %s" $check $corner [get_property $path_end slack] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $report
