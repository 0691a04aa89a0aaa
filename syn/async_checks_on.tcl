# ============================================================================
# async_checks_on.tcl : time recovery and removal again
# ============================================================================

unset_path_exceptions -to $::uod_async_pins
if {[llength [find_timing_paths -path_group asynchronous -path_delay max]] == 0} {
  error "recovery checks are still cut after the floorplan"
}
