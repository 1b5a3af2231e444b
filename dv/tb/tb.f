dv/tb/kur_tb_pkg.sv
dv/tb/kur_apb_master.sv
dv/tb/kur_axi_mem.sv
dv/tb/kur_axis_source.sv
dv/tb/kur_axis_sink.sv
dv/tb/kur_slot_hold_mon.sv
dv/tb/kur_tb.sv
dv/tb/kur_dispatch_check.sv
