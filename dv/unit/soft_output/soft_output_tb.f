rtl/kur_pkg.sv
rtl/kur_ram_1r1w.sv
rtl/kur_soft_output.sv
dv/unit/soft_output/kur_soft_output_tb.sv
