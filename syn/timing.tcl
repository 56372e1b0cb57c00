# =============================================================================
# timing.tcl
# Slow-corner timing of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_dir $::env(REPORTS_DIR)

# Reset nets are not buffered before placement, so the summary and the
# path reports time data pins only. Recovery and removal follow at the end.
set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set summary [open $report_dir/synth_summary.txt w]
puts $summary [format "%-10s %s ps" wns [sta::format_time [sta::worst_slack_cmd max] 1]]
puts $summary [format "%-10s %s ps" tns [sta::format_time [sta::total_negative_slack_cmd max] 1]]
puts $summary [format "%-10s %d" cells [llength [get_cells *]]]
puts $summary [format "%-10s %s um^2" area [sta::format_area [rsz::design_area] 1]]
close $summary

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------

report_checks -path_delay max -group_path_count 50 -endpoint_path_count 1 \
  -fields {fanout} -format full > $report_dir/synth_paths.rpt

# One line per endpoint: slack, logic depth, start point and end point
set paths [open $report_dir/synth_endpoints.txt w]
foreach path_end [find_timing_paths -path_delay max -group_path_count 20000 \
                    -endpoint_path_count 1] {
  set start [get_property $path_end startpoint]
  set depth [expr {[get_property $start is_port] ? 0 : -1}]
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] == "output" && ![get_property $pin is_port]} {
      incr depth
    }
  }
  puts $paths [format "%8.1f %3d %s %s" [get_property $path_end slack] $depth \
    [get_full_name $start] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $paths

# -----------------------------------------------------------------------------
# Recovery and removal
# -----------------------------------------------------------------------------

# Only paths from the port rst_ni are reported. In a unit run it stands for
# the synchronized reset and has an ideal driver, as a buffered tree would.
# In the whole design it is a false path into the synchronizer, whose own
# output drives every reset pin unbuffered until placement, so no figure is
# given there.
set sta_recovery_removal_checks_enabled 1
set reset_port [get_ports -quiet rst_ni]

set summary [open $report_dir/synth_summary.txt a]
set paths [open $report_dir/synth_recovery.rpt w]
foreach {check delay} {recovery max removal min} {
  set path_end {}
  if {[llength $reset_port]} {
    set path_end [lindex [find_timing_paths -from $reset_port -path_delay $delay \
                            -path_group asynchronous -group_path_count 1] 0]
  }
  if {$path_end == {}} {
    puts $summary [format "%-10s not timed, no timed path from rst_ni" $check]
    puts $paths "$check: no timed path from rst_ni"
    continue
  }
  puts $summary [format "%-10s %.1f ps" $check [get_property $path_end slack]]
  puts $paths "$check: [get_full_name [get_property $path_end endpoint]]"
}
close $summary
close $paths

if {[llength $reset_port]} {
  report_checks -from $reset_port -path_delay min_max -path_group asynchronous \
    -format full >> $report_dir/synth_recovery.rpt
}
