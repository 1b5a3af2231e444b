# Hold repair after the clock tree, with a larger buffer budget
#
# Units with wide ports need more buffers than the default budget (a fifth of
# the instances). Each corner is repaired against its own minimum input
# delays (corner_modes.tcl).

source [file join $::env(KUR_SYN_DIR) corner_modes.tcl]
estimate_parasitics -placement

repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
