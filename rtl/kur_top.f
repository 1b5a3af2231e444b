rtl/kur_pkg.sv
rtl/kur_ctrl_pkg.sv
rtl/kur_chol_pkg.sv
rtl/kur_rsqrt_table_pkg.sv
rtl/kur_pam_tables_pkg.sv
rtl/kur_tse_pkg.sv
rtl/kur_reset_sync.sv
rtl/kur_reset_seen.sv
rtl/kur_fifo.sv
rtl/kur_ram_1r1w.sv
rtl/kur_regs.sv
rtl/kur_job_desc.sv
rtl/kur_job.sv
rtl/kur_dma.sv
rtl/kur_stream_ingress.sv
rtl/kur_stream_admit.sv
rtl/kur_stream_egress.sv
rtl/kur_stream.sv
rtl/kur_prior.sv
rtl/kur_context.sv
rtl/kur_rsqrt.sv
rtl/kur_pivot_rsqrt.sv
rtl/kur_float_norm.sv
rtl/kur_chol_const.sv
rtl/kur_chol_array.sv
rtl/kur_gram_norm.sv
rtl/kur_chol_step.sv
rtl/kur_gram_chol.sv
rtl/kur_mac_bank.sv
rtl/kur_mac_output.sv
rtl/kur_mac_array.sv
rtl/kur_subst.sv
rtl/kur_trisolve.sv
rtl/kur_ledger.sv
rtl/kur_rob.sv
rtl/kur_result_arb.sv
rtl/kur_dispatch.sv
rtl/kur_tse_ctx.sv
rtl/kur_tse_slice.sv
rtl/kur_tse_prior.sv
rtl/kur_tse_cost.sv
rtl/kur_tse_corner.sv
rtl/kur_tse_nearest.sv
rtl/kur_tse_leaf.sv
rtl/kur_tse_step.sv
rtl/kur_tse_cancel.sv
rtl/kur_tse_update.sv
rtl/kur_tse_record.sv
rtl/kur_tse.sv
rtl/kur_soft_output.sv
rtl/kur_top.sv
