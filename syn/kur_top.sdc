# kur_top timing constraints (times in ps)

source [file join $::env(KUR_SYN_DIR) unit_ports.tcl]
source [file join $::env(KUR_SYN_DIR) macro_corners.tcl]

set input_max $outside_share
set input_min $outside_input_min
set output_max $outside_share
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays against the one clock
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Reset assertion is asynchronous and its release is synchronized inside the
# block, so the reset input has no timed path to the register clocks
set_input_delay -clock clk -max $input_max [get_ports rst_ni]
set_input_delay -clock clk -min $input_min [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# Scale the macro arcs to the slow corner of synthesis
macro_corner WC
