# ============================================================================
# corner_report.tcl : per-corner timing and routing figures of the layout
# ============================================================================

# The flow's own reports give the worst slack over all corners only, so this
# hook of the final report stage writes each corner's figures on a line of
# its own for the layout check to read.

set corner_report_path $::env(REPORTS_DIR)/6_corners.rpt
set corner_report [open $corner_report_path w]

# ----------------------------------------------------------------------------
# Slacks per corner
# ----------------------------------------------------------------------------
proc corner_path_slack {corner group delay} {
  set ends [find_timing_paths -path_group $group -path_delay $delay -corner $corner \
    -group_path_count 1]
  if {[llength $ends] == 0} {
    return none
  }
  return [format %.2f [get_property [lindex $ends 0] slack]]
}

foreach corner $::env(CORNERS) {
  puts $corner_report [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" \
    $corner \
    [worst_slack -max -corner $corner] \
    [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] \
    [total_negative_slack -min -corner $corner]]
  puts $corner_report [format "reset %s recovery_ws %s removal_ws %s" \
    $corner \
    [corner_path_slack $corner asynchronous max] \
    [corner_path_slack $corner asynchronous min]]
}

# ----------------------------------------------------------------------------
# Unrouted signal nets
# ----------------------------------------------------------------------------
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $corner_report "routing unrouted_nets $unrouted_nets"

close $corner_report
puts "wrote $corner_report_path"
