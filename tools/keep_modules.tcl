# Kept module ports in the router

# Set before the first step, because the design keeps the setting and later
# steps would otherwise move logic and buffers across the ports of the parts
set_opt_config -keep_module_ports 1
puts "keep_modules: ports of the kept modules held"

# Hold the drivers of port nets that reach no cell. eliminate_dead_logic would
# otherwise take out the driver of a part output that no other part reads, and
# the equivalence check then refuses both parts for the undriven port.
set held 0
foreach net [[ord::get_db_block] getNets] {
  set iterms [$net getITerms]
  if {[llength $iterms] != 1 || [llength [$net getBTerms]] > 0} {
    continue
  }
  set driver [lindex $iterms 0]
  if {[$driver getIoType] ne "OUTPUT"} {
    continue
  }
  set modnet [$driver getModNet]
  if {$modnet eq "NULL"} {
    continue
  }
  if {[llength [$modnet getModBTerms]] + [llength [$modnet getModITerms]] == 0} {
    continue
  }
  $net setDoNotTouch 1
  incr held
}
puts "keep_modules: $held port nets without loads held"

# Find whether a net inside a module reaches a cell input, there or in a
# module below
proc keep_modules_read {modnet} {
  if {$modnet eq "NULL"} {
    return 0
  }
  foreach iterm [$modnet getITerms] {
    if {[$iterm getIoType] ne "OUTPUT"} {
      return 1
    }
  }
  if {[llength [$modnet getModBTerms]] > 1} {
    return 1
  }
  foreach moditerm [$modnet getModITerms] {
    set port [$moditerm getChildModBTerm]
    if {$port ne "NULL" && [$port getIoType] ne "OUTPUT" &&
        [keep_modules_read [$port getModNet]]} {
      return 1
    }
  }
  return 0
}

# Hold the nets that enter a part input that the part does not read. The
# setup repair, when it splits such a net for its other loads, can leave the
# branch to the unread port without a driver, and the equivalence check then
# refuses the part above it (candidate-undriven-net). The unit's own input
# nets stay free, because the reset net needs the buffer tree that the repair
# builds for recovery and removal.
set unread 0
set largest 0
set free_ports 0
foreach modinst [[ord::get_db_block] getModInsts] {
  foreach moditerm [$modinst getModITerms] {
    set port [$moditerm getChildModBTerm]
    if {$port eq "NULL" || [$port getIoType] ne "INPUT" ||
        [keep_modules_read [$port getModNet]]} {
      continue
    }
    set outside [$moditerm getModNet]
    if {$outside eq "NULL"} {
      continue
    }
    set net [$outside findRelatedNet]
    if {$net eq "NULL"} {
      error "keep_modules: no net reaches [$modinst getHierarchicalName]/[$port getName]"
    }
    if {[llength [$net getBTerms]] > 0} {
      incr free_ports
      continue
    }
    if {![$net isDoNotTouch]} {
      $net setDoNotTouch 1
      incr unread
      set largest [expr {max($largest, [llength [$net getITerms]] - 1)}]
    }
  }
}
puts "keep_modules: $unread nets into unread part inputs held, up to $largest loads each;\
  $free_ports unread part inputs on unit inputs left free"
