+incdir+dv/unit/linear
rtl/kur_pkg.sv
rtl/kur_fifo.sv
rtl/kur_mac_bank.sv
rtl/kur_mac_output.sv
rtl/kur_mac_array.sv
rtl/kur_subst.sv
rtl/kur_trisolve.sv
dv/unit/linear/tb_downlink.sv
