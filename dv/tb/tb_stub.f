rtl/kur_pkg.sv
dv/tb/kur_tb_stub_top.sv
-f dv/tb/tb.f
