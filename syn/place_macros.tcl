# Register-file macros in rows at the bottom of the core
#
# Each macro is placed R0, so its pins face a channel on its left, on a 2.16 um
# grid in y (whole rows and M4 tracks). Its left edge sits half-way between two
# M5 tracks, so no M5 track runs over the M4 pins. Where a track did, the router
# left spacing faults at nearly every pin of that macro.

set channel 8.0
set row_gap 6.0
set grid_y 2.16
set pin_depth 0.024
set strip_depth 0.1

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDefUnits]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set m5 [[ord::get_db_tech] findLayer M5]

# Collect the macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

# Fill rows from the left, leaving the pin channel ahead of each macro
set x [expr {$core_x0 + $channel}]
set y [expr {ceil(($core_y0 + 1.0) / $grid_y) * $grid_y}]
foreach inst $macros {
  set width [expr {[[$inst getMaster] getWidth] / double($dbu)}]
  set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
  if {$x + $width > $core_x1 - 1.0} {
    set x [expr {$core_x0 + $channel}]
    set y [expr {ceil(($y + $height + $row_gap) / $grid_y) * $grid_y}]
  }
  set x_snapped [expr {round(($x - 0.024) / 0.048) * 0.048 + 0.024}]
  place_macro -macro_name [$inst getName] -location [list $x_snapped $y] -orientation R0 -exact
  $inst setPlacementStatus FIRM
  puts "place_macros: [$inst getName] at $x_snapped $y"

  # Block M5 over the strip between the pins and the macro's own M4
  # obstruction. A via dropped there from M5 widens the M4 landing into the
  # power rails beside the pin, which the router left as spacing faults.
  set strip_x0 [expr {round(($x_snapped + $pin_depth) * $dbu)}]
  set strip_x1 [expr {round(($x_snapped + $strip_depth) * $dbu)}]
  set strip_y0 [expr {round($y * $dbu)}]
  set strip_y1 [expr {round(($y + $height) * $dbu)}]
  odb::dbObstruction_create $block $m5 $strip_x0 $strip_y0 $strip_x1 $strip_y1
  set x [expr {$x_snapped + $width + $channel}]
}
