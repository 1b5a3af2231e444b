# Corner derates of the register-file macro

# The macro's library has one typical table (tt_1.0_25.0), read at both
# corners. Its arcs are scaled at each corner by the spread between TT and
# that corner of the kit's own register (DFFHQNx1, RVT). The clock-to-output
# delay of that register is 1.41 to 1.59 times its TT value at SS and 0.67 to
# 0.73 times at FF, so the macro's clock-to-output delay takes 1.6 at WC and
# 0.65 at BC. The early delay at WC and the late one at BC keep the TT table,
# which is pessimistic for the checks that use them.
#
# The register's setup and hold tables cross zero, so their ratios mean
# nothing. Their largest rise over TT is taken instead and put on the macro's
# 50 ps checks: setup 19.9 ps at SS (20 ps, a factor of 1.4) and 14.3 ps at FF
# (15 ps, 1.3), hold 27.6 ps at SS and 11.2 ps at FF. Mode WC also times the
# flow's BC scene with its own constraints, so its hold margin would hold at
# BC anyway, and both corners take the larger one (30 ps, 1.6).
set macro_cell fakeregfile_128x64
set macro_derates {
  WC {delay_late 1.6 delay_early 1.0 setup 1.4 hold 1.6}
  BC {delay_late 1.0 delay_early 0.65 setup 1.3 hold 1.6}
}

# Set the macro derates of one corner, all four, so that a mode copied from
# another corner's constraints keeps none of them
proc macro_corner {corner} {
  set cells [get_lib_cells -quiet */$::macro_cell]
  if {[llength $cells] == 0} {
    return
  }
  set derate [dict get $::macro_derates $corner]
  set_timing_derate -late -cell_delay [dict get $derate delay_late] $cells
  set_timing_derate -early -cell_delay [dict get $derate delay_early] $cells
  set_timing_derate -late -cell_check [dict get $derate setup] $cells
  set_timing_derate -early -cell_check [dict get $derate hold] $cells
}
