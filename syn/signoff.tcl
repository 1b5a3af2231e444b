# Routed unit check at one corner: wiring, setup, hold, recovery and removal
#
# openroad -exit syn/signoff.tcl, with SIGNOFF_CORNER (WC or BC), RESULTS_DIR,
# REPORTS_DIR, PLATFORM_DIR, ADDITIONAL_LEFS, KUR_SYN_DIR and that corner's
# LIB_FILES in the environment.
# Prints one "signoff:" line a figure and exits 1 when a check fails.

set results $::env(RESULTS_DIR)
set platform $::env(PLATFORM_DIR)

# Read one corner alone, because the fast libraries lack some arcs of the
# slow ones, and with both corners read the fast tables of those arcs go unused
set corner $::env(SIGNOFF_CORNER)
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}

# Read the routed layout
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_def $results/6_final.def
set failures 0
set block [ord::get_db_block]

# Escape the part paths of a layout with parts (u_update/net24222 becomes
# u_update\/net24222). The DEF holds them as flat names, which the SPEF reader
# splits at the divider and then finds no part to look in, so their nets were
# timed with pin loads alone. Escaped, each reads as one flat name, and the
# reader matches the routed SPEF's names to them by its escaped form.
set escaped_insts 0
set escaped_nets 0
set refused {}
foreach kind {insts nets} objects [list [$block getInsts] [$block getNets]] {
  foreach object $objects {
    set name [$object getName]
    if {![regexp {(^|[^\\])(\\\\)*/} $name]} {
      continue
    }
    set flat [string map {/ \\/} $name]
    if {[string first "\\/" $name] >= 0 || ![$object rename $flat]} {
      lappend refused $name
      continue
    }
    incr escaped_$kind
  }
}
puts "signoff: part paths escaped in $escaped_insts instances and $escaped_nets nets,\
  [llength $refused] refused"
foreach name [lrange $refused 0 19] {
  puts "  refused: $name"
}
if {[llength $refused] > 0} {
  incr failures
}

read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# Count the drivers that the parasitics leave without wires or with some
# loads unwired. A partly wired driver always has loads. An unwired one
# fails when its net reaches a cell input or an output port. An output left
# unconnected, or alone on its net, drives no wire. A listed name that
# cannot be found fails.
with_output_to_variable annotation {
  report_parasitic_annotation -report_unannotated
}
set unwired {}
set partial {}
set stated {}
set section ""
foreach line [split $annotation "\n"] {
  if {[regexp {^Found (\d+) (unannotated|partially unannotated) drivers\.$} $line -> count kind]} {
    set section $kind
    dict set stated $kind $count
  } elseif {[regexp {^ (\S+)$} $line -> name]} {
    if {$section eq "unannotated"} {
      lappend unwired $name
    } else {
      lappend partial $name
    }
  } elseif {[regexp {^  \S+$} $line] && $section eq "partially unannotated"} {
    continue
  } elseif {[string trim $line] ne ""} {
    puts "  unparsed annotation line '$line'"
    incr failures
  }
}
if {[dict size $stated] != 2 ||
    [dict get $stated unannotated] != [llength $unwired] ||
    [dict get $stated "partially unannotated"] != [llength $partial]} {
  puts "  annotation report lists $stated, read [llength $unwired] and [llength $partial]"
  incr failures
}
set loaded {}
foreach name $partial {
  lappend loaded "$name (partly wired)"
}
set unconnected 0
set alone 0
foreach name $unwired {
  set pin [get_pins -quiet $name]
  set port [$block findBTerm $name]
  if {$pin ne ""} {
    set net [[sta::sta_to_db_pin $pin] getNet]
  } elseif {$port ne "NULL"} {
    set net [$port getNet]
  } else {
    lappend loaded "$name (not found)"
    continue
  }
  if {$net eq "NULL"} {
    incr unconnected
    continue
  }
  set loads 0
  foreach iterm [$net getITerms] {
    if {[$iterm getIoType] ne "OUTPUT"} {
      incr loads
    }
  }
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] ne "INPUT"} {
      incr loads
    }
  }
  if {$loads > 0} {
    lappend loaded "$name (net [$net getName], $loads loads)"
  } else {
    incr alone
  }
}
puts "signoff: corner $corner parasitics missing on [llength $unwired] drivers and partly on\
  [llength $partial], [llength $loaded] of them with loads"
puts "  without loads: $unconnected outputs on no net, $alone alone on their net"
foreach name [lrange $loaded 0 19] {
  puts "  driver with loads and no wire: $name"
}
if {[llength $loaded] > 0} {
  incr failures
}
set dbu [$block getDefUnits]
set unit [$block getName]

# Set this corner's minimum input delays and macro derates, as the router's
# hold repair did
source [file join $::env(KUR_SYN_DIR) crossings.tcl]
crossing_holds $unit $corner
macro_corner $corner

# Earliest and latest clock arrival at a register or macro, against the
# figure that the neighbours' minimum input delays assume
set early {}
set late {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if {$early eq "" || $arrival < $early} {
    set early $arrival
  }
  set arrival [get_property $pin arrival_max_rise]
  if {$late eq "" || $arrival > $late} {
    set late $arrival
  }
}
set figure [dict get $clock_tree_early $unit $corner]
puts [format "signoff: clock tree %.2f to %.2f ps, figure %d ps" $early $late $figure]
if {$early < $figure} {
  incr failures
}

# Placed cells without fill, macros, core and die
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] ne "CORE_SPACER"} {
    incr cells
  }
}
set core [$block getCoreArea]
set die [$block getDieArea]
set core_area [expr {round([$core dx] / double($dbu) * [$core dy] / double($dbu))}]
set die_x [expr {[$die dx] / double($dbu)}]
set die_y [expr {[$die dy] / double($dbu)}]
puts "signoff: cells $cells, macros $macros, core area $core_area um2, die $die_x x $die_y um"

# Count signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signoff: signal nets $signal_nets, unrouted $unrouted"
if {$unrouted != 0} {
  incr failures
}

# Count the router's remaining violations; a missing report fails
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set violations 0
  set lines 0
  set handle [open $drc_report r]
  while {[gets $handle line] >= 0} {
    if {[string trim $line] ne ""} {
      incr lines
    }
    if {[string match -nocase "*violation type*" $line]} {
      incr violations
    }
  }
  close $handle
  puts "signoff: router DRC violations $violations"

  # Text that names no violation is not read as clean
  if {$violations != 0 || $lines != 0} {
    incr failures
  }
} else {
  puts "signoff: router DRC report missing ($drc_report)"
  incr failures
}

# Worst setup and hold slack
set setup [sta::format_time [sta::worst_slack_cmd max] 2]
set hold [sta::format_time [sta::worst_slack_cmd min] 2]
puts "signoff: corner $corner setup slack $setup ps, hold slack $hold ps"
if {$setup < 0 || $hold < 0} {
  incr failures
}
report_checks -path_delay max -format end -group_path_count 5
report_checks -path_delay min -format end -group_path_count 5

# Name the start of each of those paths
report_checks -path_delay max -format short -group_path_count 5
report_checks -path_delay min -format short -group_path_count 5

# Count the reset pins driven by logic, and those of them with no recovery
# or removal check. A pin of a tie cell holds no release.
set reset_pins {}
set untimed 0
set drivers {}
foreach pin [all_registers -async_pins] {
  set net [get_full_name [get_nets -of_objects $pin]]
  if {![dict exists $drivers $net]} {
    set driver [get_pins -quiet -of_objects [get_nets $net] -filter "direction == output"]
    set tied [expr {$driver ne "" && \
      [string match "TIE*" [get_property [get_cells -of_objects $driver] ref_name]]}]
    dict set drivers $net $tied
  }
  if {[dict get $drivers $net]} {
    continue
  }
  lappend reset_pins $pin
  foreach slack [list [get_property $pin slack_max] [get_property $pin slack_min]] {
    if {[string match -nocase "*inf*" $slack]} {
      incr untimed
      break
    }
  }
}

# Worst recovery and removal slack; a unit with no timed release fails
set reset_slacks {}
foreach delay {max min} {
  set paths {}
  if {[llength $reset_pins] > 0} {
    set paths [find_timing_paths -to $reset_pins -path_delay $delay \
      -group_path_count 1 -sort_by_slack]
  }
  if {[llength $paths] == 0} {
    lappend reset_slacks none
    incr failures
    continue
  }
  set slack [get_property [lindex $paths 0] slack]
  lappend reset_slacks [format "%.2f" $slack]
  if {$slack < 0} {
    incr failures
  }
}
lassign $reset_slacks recovery removal
puts "signoff: corner $corner recovery slack $recovery ps, removal slack $removal ps,\
  reset pins [llength $reset_pins], untimed $untimed"
if {[llength $reset_pins] == 0 || $untimed != 0} {
  incr failures
}
if {[llength $reset_pins] > 0} {
  report_checks -to $reset_pins -path_delay max -format end -group_path_count 5
  report_checks -to $reset_pins -path_delay min -format end -group_path_count 5
}

puts "signoff: [expr {$failures == 0 ? "pass" : "FAIL"}] ($failures failed checks)"
exit [expr {$failures == 0 ? 0 : 1}]
