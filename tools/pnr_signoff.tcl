# Sign-off figures per corner

# Sourced by the flow after its final report, with the routed parasitics read
set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Count wiring faults by metal
set faults [check_wiring]
puts $signoff "wiring faults $faults"

# Sum slacks per corner and check type, one path per endpoint
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst_paths [find_timing_paths -corner $corner -path_delay $delay \
      -sort_by_slack -group_path_count 1 -endpoint_path_count 1]
    if {[llength $worst_paths] == 0} {
      puts $signoff "corner $corner $check no paths"
      continue
    }
    set worst [get_property [lindex $worst_paths 0] slack]
    set failing [find_timing_paths -corner $corner -path_delay $delay \
      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]
    set total 0.0
    foreach path $failing {
      set total [expr {$total + [get_property $path slack]}]
    }
    puts $signoff [format "corner %s %s worst %.1f tns %.1f failing %d" \
      $corner $check $worst $total [llength $failing]]

    # Keep the worst paths for the designers
    report_checks -corner $corner -path_delay $delay -group_path_count 20 \
      -format end > $::env(REPORTS_DIR)/6_signoff_${corner}_${check}_ends.rpt
    report_checks -corner $corner -path_delay $delay -group_path_count 3 \
      -format full_clock_expanded > $::env(REPORTS_DIR)/6_signoff_${corner}_${check}_paths.rpt
  }
}
close $signoff
