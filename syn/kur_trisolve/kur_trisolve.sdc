# Solver port budgets

source [file join $::env(KUR_SYN_DIR) unit_ports.tcl]

# Job unit and context broadcast
unit_input [get_ports job_i*] register near
unit_input [get_ports {bcast_valid_i bcast_i*}] register far

# MAC array
unit_input [get_ports {bvec_valid_i bvec_i*}] register near
unit_output [get_ports bvec_ready_o] logic near
unit_output [get_ports {wvec_valid_o wvec_o*}] register near
unit_input [get_ports wvec_ready_i] logic near

# Dispatcher
unit_output [get_ports {zvec_valid_o zvec_o*}] register near
unit_input [get_ports zvec_ready_i] logic near

# Stream vectors, gated by the direction at the top level
unit_input [get_ports vec_valid_i] logic near
unit_input [get_ports vec_i*] register near
unit_output [get_ports vec_ready_o] logic near
