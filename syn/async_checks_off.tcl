# ============================================================================
# async_checks_off.tcl : time data pins only before placement
# ============================================================================

# The synchronized reset reaches every flop unbuffered until the resizer runs
# after global placement, so its recovery and removal checks miss by far and
# would steer the floorplan repair and the timing-driven placer. They are cut
# in these steps only. async_checks_on.tcl takes the cut back before the
# floorplan writes its constraints, and the later steps time them again.
set ::uod_async_pins [all_registers -async_pins]
set_false_path -to $::uod_async_pins
