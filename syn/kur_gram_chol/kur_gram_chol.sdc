# Gram and Cholesky unit port budgets

source [file join $::env(KUR_SYN_DIR) unit_ports.tcl]

# Job unit
unit_input [get_ports {job_i* job_start_i job_stop_i*}] register near
unit_output [get_ports {err_valid_o err_o*}] register near

# Context store
unit_input [get_ports {start_valid_i start_ctx_i* start_channel_i* start_first_i*}] register near
unit_output [get_ports start_ready_o] logic near
unit_output [get_ports {h_rd_valid_o h_rd_o*}] logic near
unit_input [get_ports h_rd_ready_i] logic near
unit_input [get_ports {h_data_valid_i h_data_i*}] register near
unit_output [get_ports {row_valid_o row_o* done_valid_o done_failed_o}] register near
