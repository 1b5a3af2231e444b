# Hold repair after the clock tree, with a larger buffer budget
#
# Units with wide ports need more buffers than the default budget (a fifth of
# the instances). Each corner is repaired against its own minimum input
# delays (corner_modes.tcl).

source [file join $::env(KUR_SYN_DIR) corner_modes.tcl]
estimate_parasitics -placement

# Keep the unit's setup margin, as the flow's own repair does
set setup_margin 0
if {[info exists ::env(SETUP_SLACK_MARGIN)] && $::env(SETUP_SLACK_MARGIN) ne ""} {
  set setup_margin $::env(SETUP_SLACK_MARGIN)
}
repair_timing -hold -hold_margin 0 -setup_margin $setup_margin -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
