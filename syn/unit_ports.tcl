# Shares of the clock period at the unit ports (times in ps)

set clock_period 3000

# Share of a register at either end of a crossing, counted from the clock
# edge at the unit's clock port as the unit runs time it. A register launch
# holds the unit's own clock tree, the clock-to-output time and the port
# buffer. The large units (the dispatcher, the solver, the MAC array, the Gram
# and Cholesky unit and the engine) have trees of some 400 ps at WC after
# layout, the others less. A register capture holds the port buffer, an enable
# or reset multiplexer and the setup time, with the hold buffers that the
# unit's own clock tree makes room for. A valid that drives the enables of a
# wide register, or a value written into one of many entries, adds the
# buffer tree of that net.
set register_launch 600
set large_register_launch 750
set register_capture 100
set enable_capture 350

# Share outside the block at its ports, the one kur_top.sdc gives
set outside_share [expr {round(0.30 * $clock_period)}]

# Wire between units, with repeaters: near is an adjacent unit, far crosses
# the floorplan to or from the twelve engines
set wire_near 150
set wire_far 500

# Logic of the top level between units: the direction multiplexers and the
# gates that steer a valid or ready by direction, and the reduction of the
# engines' idle flags
set gate_mux 50
set gate_reduce 100

# Earliest clock arrival at a register or macro clock pin of each unit after
# layout, at WC and BC: 85 percent of the arrival read, rounded down to 10 ps.
# The margin covers the tree's change from one layout to the next, which was
# 31 ps in the dispatcher. The synthesis guide gives the layouts read. The
# top level's own register, the last stage of the reset synchronizer, is taken
# to be clocked at the edge that reaches the unit clock ports, the earliest
# that the shares allow.
set clock_tree_early {
  kur_top         {WC 0 BC 0}
  kur_regs        {WC 60 BC 30}
  kur_job         {WC 70 BC 40}
  kur_dma         {WC 70 BC 40}
  kur_context     {WC 70 BC 40}
  kur_stream      {WC 110 BC 60}
  kur_prior       {WC 90 BC 60}
  kur_soft_output {WC 60 BC 40}
  kur_dispatch    {WC 140 BC 90}
  kur_trisolve    {WC 140 BC 90}
  kur_gram_chol   {WC 140 BC 90}
  kur_mac_array   {WC 140 BC 90}
  kur_tse         {WC 140 BC 90}
}

# Fastest clock-to-output of a register (DFFHQNx1 at the smallest slew and
# load of its tables), rounded down
set register_output_early {WC 68 BC 32}

# Earliest input at a block port, as kur_top.sdc sets it. Outputs need no
# hold margin beyond the receiver's own tree.
set outside_input_min 50
set output_min 0

# Corner of the minimum input delays that a unit's SDC sets. The router's
# hold repair and the sign-off set each corner's own (crossing_holds).
set crossing_corner WC

# Stop the run when a unit's crossings were not applied
proc require_crossings {} {
  if {![info exists ::crossings_applied]} {
    error "port budgets not applied, the constraints are incomplete"
  }
}
