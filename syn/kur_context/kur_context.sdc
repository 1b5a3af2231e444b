# Context store port budgets

source [file join $::env(KUR_SYN_DIR) unit_ports.tcl]

# Job unit
unit_input [get_ports {job_i* job_start_i job_active_i job_stop_i*}] register near
unit_output [get_ports {err_valid_o err_o*}] register near
unit_output [get_ports idle_o] logic near

# DMA master: channel reads
unit_output [get_ports {chan_rd_req_valid_o chan_rd_req_o*}] logic near
unit_input [get_ports chan_rd_req_ready_i] logic near
unit_input [get_ports {chan_rd_beat_valid_i chan_rd_beat_i*}] register near
unit_output [get_ports chan_rd_beat_ready_o] logic near

# Gram unit: H reads, start, rows and done
unit_input [get_ports {gram_h_rd_valid_i gram_h_rd_i*}] logic near
unit_output [get_ports gram_h_rd_ready_o] logic near
unit_output [get_ports {gram_h_data_valid_o gram_h_data_o*}] register near
unit_output [get_ports {chol_start_valid_o chol_start_ctx_o* chol_start_channel_o* chol_start_first_o*}] register near
unit_input [get_ports chol_start_ready_i] logic near
unit_input [get_ports {chol_row_valid_i chol_row_i* chol_done_valid_i chol_done_failed_i}] register near

# MAC array: H reads
unit_input [get_ports {bank_h_rd_valid_i bank_h_rd_i*}] logic near
unit_output [get_ports bank_h_rd_ready_o] logic near
unit_output [get_ports {bank_h_data_valid_o bank_h_data_o*}] register near

# Context broadcast to the engines, MAC array, solver and soft-output unit
unit_output [get_ports {bcast_valid_o bcast_o*}] register far

# Stream unit admission, and releases through the direction multiplexer
unit_output [get_ports ctx_status_o*] register near
unit_input [get_ports {admit_valid_i admit_ctx_i*}] logic near
unit_input [get_ports {release_valid_i release_ctx_i*}] logic near
