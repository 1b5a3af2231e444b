# Timing mode for each corner

# A port delay has one value in a mode, whatever the corners that time it,
# so the minimum input delays of WC and BC each need a mode of their own.
# The flow's own corners stay in mode WC. Mode BC gets a second BC scene,
# and the BC scene of mode WC, whose minimum delays are the later ones of WC,
# adds no check that the new scene lacks.
proc corner_modes {} {
  set unit $::env(DESIGN_NAME)
  set modes [lmap mode [get_modes] {get_name $mode}]
  if {"BC" in $modes} {
    return
  }

  # Copy the constraints of the step into both modes
  set sdc_file [file join $::env(OBJECTS_DIR) corner_modes.sdc]
  write_sdc -no_timestamp $sdc_file
  read_sdc -mode WC $sdc_file
  read_sdc -mode BC $sdc_file

  # Set each corner's minimum input delays and macro derates
  uplevel #0 [list source [file join $::env(KUR_SYN_DIR) crossings.tcl]]
  set_mode BC
  crossing_holds $unit BC
  macro_corner BC
  define_scene BC -mode BC -liberty $::env(BC_LIB_FILES)
  set_mode WC
  crossing_holds $unit WC
  macro_corner WC
  puts "corner_modes: $unit timed in modes [lmap mode [get_modes] {get_name $mode}],\
    scenes [lmap scene [get_scenes] {get_name $scene}]"
}

corner_modes
