# Unit port budgets (times in ps)

set clock_period 3000

# Neighbour launch and capture at the slow corner
set launch_register 60
set launch_logic 1050
set capture_register 30
set capture_logic 1050

# Wire between units, with repeaters: near is an adjacent unit, far crosses
# the floorplan to or from the twelve engines
set wire_near 150
set wire_far 500

# Earliest input at the fast corner: the neighbour's clock tree and its
# register. Outputs need no hold margin beyond the receiver's own tree.
set input_min 100
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk_i]

# Reset assertion is asynchronous and its release is synchronized in the
# block, so the reset input has no timed path
set_input_delay -clock clk -max $launch_register [get_ports rst_ni]
set_input_delay -clock clk -min $input_min [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# Input delay from a neighbour's register or logic over a near or far wire
proc unit_input {ports source wire} {
  set launch [set ::launch_$source]
  set flight [set ::wire_$wire]
  set_input_delay -clock clk -max [expr {$launch + $flight}] $ports
  set_input_delay -clock clk -min $::input_min $ports
}

# Output delay into a neighbour's register or logic over a near or far wire
proc unit_output {ports sink wire} {
  set capture [set ::capture_$sink]
  set flight [set ::wire_$wire]
  set_output_delay -clock clk -max [expr {$capture + $flight}] $ports
  set_output_delay -clock clk -min $::output_min $ports
}
