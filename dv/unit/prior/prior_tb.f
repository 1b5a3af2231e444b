rtl/kur_pkg.sv
rtl/kur_ram_1r1w.sv
rtl/kur_prior.sv
dv/unit/prior/kur_prior_tb.sv
