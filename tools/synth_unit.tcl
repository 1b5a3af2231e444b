# Unit synthesis at the slow corner, with a reference for the equivalence check
#
# gatesyn tools/synth_unit.tcl TOP FILE_LIST SDC OUT_DIR THREADS LIB...
# OUT_DIR gets TOP.v, the reports, the register record (registers.txt), and
# in/ref.v with in/st for eqcheck.
# SYNTH_KEEP names modules built once with their ports (the units, for the
# reduced block and for the stand-ins of the top level alone);
# SYNTH_KEEP_IN_PLACE names modules kept with their ports and built where they
# stand (the engine's parts, for a unit run); SYNTH_BLACKBOXES names modules
# left as black boxes (the units' boxes, for the top level alone);
# SYNTH_DONT_USE names further cells the unit may not use;
# SYNTH_NO_REFERENCE=1 skips the reference and the stages.

lassign $argv top file_list sdc out_dir threads
set libs [lrange $argv 5 end]

# Read the file list, skipping comments and blank lines
proc list_sources {file_list} {
  set sources {}
  set handle [open $file_list r]
  while {[gets $handle line] >= 0} {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend sources $line
  }
  close $handle
  return $sources
}

file mkdir $out_dir/in
set_thread_count $threads

# Slow-corner cells, macros last
foreach lib $libs {
  read_liberty $lib
}
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
if {[info exists ::env(SYNTH_DONT_USE)]} {
  lappend dont_use {*}$::env(SYNTH_DONT_USE)
}
set_dont_use $dont_use
set_design_rules -same_polarity
set_reset_inputs rst_ni
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}
if {[info exists ::env(SYNTH_KEEP_IN_PLACE)] && $::env(SYNTH_KEEP_IN_PLACE) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP_IN_PLACE)
}

# Black boxes of the top level alone
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    read_rtl -blackbox $module
  }
}
read_rtl -top $top -define KUR_RAM_MACROS -define SYNTHESIS [list_sources $file_list]
link_design $top
# Unit constraints may source the shared budgets in KUR_SYN_DIR
if {[info exists ::env(KUR_SYN_DIR)]} {
  read_sdc -read_dir $::env(KUR_SYN_DIR) $sdc
} else {
  read_sdc $sdc
}

# Reference for the equivalence checker
if {![info exists ::env(SYNTH_NO_REFERENCE)] || !$::env(SYNTH_NO_REFERENCE)} {
  puts "synth_unit: writing reference for $top"
  write_reference -findings $out_dir/in/ref.found $out_dir/in/ref.v
}

# Stages serve only the equivalence check against the reference
puts "synth_unit: synthesizing $top"
if {[info exists ::env(SYNTH_NO_REFERENCE)] && $::env(SYNTH_NO_REFERENCE)} {
  synthesize
} else {
  synthesize -stages $out_dir/in/st
}
write_netlist $out_dir/$top.v
write_register_record $out_dir/registers.txt

# Reports
puts "synth_unit: writing reports"
set report [open $out_dir/report.txt w]
puts $report [report_cell_usage]
close $report
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 10 -format end > $out_dir/paths_end.txt
report_checks -path_count 3 > $out_dir/paths_full.txt
report_wns -max > $out_dir/wns.txt
report_tns -max > $out_dir/tns.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_design_area > $out_dir/area.txt
puts "synth_unit: done $top"
