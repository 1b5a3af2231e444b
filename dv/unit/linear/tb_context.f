rtl/kur_pkg.sv
rtl/kur_ram_1r1w.sv
rtl/kur_context.sv
dv/unit/linear/tb_context.sv
