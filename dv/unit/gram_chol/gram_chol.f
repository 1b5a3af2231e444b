rtl/kur_pkg.sv
rtl/kur_chol_pkg.sv
rtl/kur_rsqrt_table_pkg.sv
rtl/kur_fifo.sv
rtl/kur_rsqrt.sv
rtl/kur_pivot_rsqrt.sv
rtl/kur_float_norm.sv
rtl/kur_chol_const.sv
rtl/kur_chol_array.sv
rtl/kur_gram_norm.sv
rtl/kur_chol_step.sv
rtl/kur_gram_chol.sv
