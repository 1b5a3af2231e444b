# MAC array port budgets

source [file join $::env(KUR_SYN_DIR) unit_ports.tcl]

# Job unit and context broadcast
unit_input [get_ports {job_i* job_start_i}] register near
unit_input [get_ports {bcast_valid_i bcast_i*}] register far
unit_output [get_ports {sat_valid_o sat_count_o*}] register near

# Context store
unit_output [get_ports {h_rd_valid_o h_rd_o*}] logic near
unit_input [get_ports h_rd_ready_i] logic near
unit_input [get_ports {h_data_valid_i h_data_i*}] register near
unit_output [get_ports {release_valid_o release_ctx_o*}] logic near

# Stream vectors, gated by the direction at the top level
unit_input [get_ports vec_valid_i] logic near
unit_input [get_ports vec_i*] register near
unit_output [get_ports vec_ready_o] logic near

# Solver
unit_output [get_ports {bvec_valid_o bvec_o*}] register near
unit_input [get_ports bvec_ready_i] logic near
unit_input [get_ports {wvec_valid_i wvec_i*}] register near
unit_output [get_ports wvec_ready_o] logic near

# Output beats through the direction multiplexer to the stream unit
unit_output [get_ports {out_valid_o out_o*}] logic near
unit_input [get_ports out_ready_i] logic near
