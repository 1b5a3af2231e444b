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
