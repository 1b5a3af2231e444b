# APB register unit port budgets

source [file join $::env(KUR_SYN_DIR) unit_ports.tcl]

# APB slave and interrupt at the block ports
unit_input [get_ports apb_req_i*] register near
unit_output [get_ports apb_rsp_o*] register near
unit_output [get_ports irq_o] register near

# Job unit
unit_output [get_ports regs_to_job_o*] logic near
unit_input [get_ports job_to_regs_i*] register near
