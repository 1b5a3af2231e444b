rtl/kur_pkg.sv
rtl/kur_pam_tables_pkg.sv
rtl/kur_tse_pkg.sv
rtl/kur_fifo.sv
rtl/kur_ram_1r1w.sv
rtl/kur_tse_ctx.sv
rtl/kur_tse_cost.sv
rtl/kur_tse_slice.sv
rtl/kur_tse_prior.sv
rtl/kur_tse_corner.sv
rtl/kur_tse_nearest.sv
rtl/kur_tse_leaf.sv
rtl/kur_tse_step.sv
rtl/kur_tse_cancel.sv
rtl/kur_tse_update.sv
rtl/kur_tse_record.sv
rtl/kur_tse.sv
