rtl/kur_pkg.sv
rtl/kur_ctrl_pkg.sv
rtl/kur_reset_sync.sv
rtl/kur_reset_seen.sv
rtl/kur_job_desc.sv
rtl/kur_regs.sv
rtl/kur_job.sv
dv/unit/ctrl/kur_ctrl_tb_pkg.sv
dv/unit/ctrl/kur_ctrl_dma_model.sv
dv/unit/ctrl/kur_ctrl_tb.sv
