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
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

set failures 0

# Count drivers with loads that the parasitics leave without wires. A net
# whose names the reader does not match is timed with its pin loads alone,
# so such a driver fails; an unused output of a cell drives no wire.
with_output_to_variable annotation {
  report_parasitic_annotation -report_unannotated
}
set listed 0
set bare 0
foreach line [split $annotation "\n"] {
  if {![regexp {^\s+(\S+)$} $line -> name]} {
    continue
  }
  incr listed
  set net [get_nets -quiet -of_objects [get_pins -quiet $name]]
  if {$net eq ""} {
    incr bare
  } elseif {[llength [get_pins -quiet -of_objects $net -filter "direction==input"]] > 0} {
    incr bare
  }
}
puts "signoff: corner $corner parasitics missing on $listed drivers, $bare of them with loads"
if {$bare > 0} {
  incr failures
}
set block [ord::get_db_block]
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
