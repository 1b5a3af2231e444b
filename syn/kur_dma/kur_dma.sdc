# DMA master port budgets

source [file join $::env(KUR_SYN_DIR) unit_ports.tcl]

# Job unit: descriptor reads and completion writes
unit_input [get_ports {desc_rd_req_valid_i desc_rd_req_i* cpl_wr_req_valid_i cpl_wr_req_i*}] logic near
unit_output [get_ports {desc_rd_req_ready_o cpl_wr_req_ready_o}] logic near
unit_output [get_ports {desc_rd_beat_valid_o desc_rd_beat_o* cpl_wr_rsp_valid_o cpl_wr_rsp_o*}] register near
unit_input [get_ports desc_rd_beat_ready_i] logic near
unit_output [get_ports rd_idle_o] logic near

# Context store: channel reads
unit_input [get_ports {chan_rd_req_valid_i chan_rd_req_i*}] logic near
unit_output [get_ports chan_rd_req_ready_o] logic near
unit_output [get_ports {chan_rd_beat_valid_o chan_rd_beat_o*}] register near
unit_input [get_ports chan_rd_beat_ready_i] logic near

# AXI master at the block ports
unit_output [get_ports axi_req_o*] register near
unit_input [get_ports axi_rsp_i*] register near
