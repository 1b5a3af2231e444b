# Stream unit port budgets

source [file join $::env(KUR_SYN_DIR) unit_ports.tcl]

# Block ingress and egress streams
unit_input [get_ports ingress_req_i*] register near
unit_output [get_ports ingress_rsp_o*] register near
unit_output [get_ports egress_req_o*] register near
unit_input [get_ports egress_rsp_i*] logic near

# Job unit
unit_input [get_ports {job_i* job_start_i job_active_i job_code_i* job_stop_i*}] register near
unit_output [get_ports {err_valid_o err_o*}] register near
unit_output [get_ports {egress_commit_o egress_done_o}] logic near
unit_output [get_ports {vectors_admitted_o* vectors_emitted_o*}] logic near

# Context store
unit_input [get_ports ctx_status_i*] register near
unit_output [get_ports {admit_valid_o admit_ctx_o*}] logic near

# Vectors to the MAC array or solver, through the direction multiplexer
unit_output [get_ports {vec_valid_o vec_o*}] logic near
unit_input [get_ports vec_ready_i] logic near

# Output beats from the dispatcher or MAC array
unit_input [get_ports {out_valid_i out_i*}] logic near
unit_output [get_ports out_ready_o] logic near
