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

# The synchronized reset is timed from where it is launched. A unit takes it
# on rst_ni, with the port delays and an ideal net. In the whole design
# rst_ni is a false path, and the reset is launched by the synchronizer's
# registers onto one net that reaches every reset pin unbuffered until
# placement. That net is buffered here, in memory only, as placement will
# buffer it. The figures above are taken before, and nothing is written.
set sta_recovery_removal_checks_enabled 1

if {$::env(DESIGN_NAME) eq "kun_dcls_top"} {
  set reset_source [get_cells -quiet u_reset_sync.*]
  set source_name "the reset synchronizer"
  repair_design -pre_placement
} else {
  set reset_source [get_ports -quiet rst_ni]
  set source_name "rst_ni"
}
if {![llength $reset_source]} {
  error "no $source_name to time recovery and removal from"
}

set summary [open $report_dir/synth_summary.txt a]
set paths [open $report_dir/synth_recovery.rpt w]
foreach {check delay} {recovery max removal min} {
  set path_end [lindex [find_timing_paths -from $reset_source -path_delay $delay \
                          -path_group asynchronous -group_path_count 1] 0]
  if {$path_end == {}} {
    close $summary
    close $paths
    error "no $check path from $source_name"
  }
  puts $summary [format "%-10s %.1f ps" $check [get_property $path_end slack]]
  puts $paths [format "%-10s %8.1f %s %s" $check [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $summary
close $paths

report_checks -from $reset_source -path_delay min_max -path_group asynchronous \
  -format full >> $report_dir/synth_recovery.rpt
