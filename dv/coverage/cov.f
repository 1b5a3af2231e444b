dv/coverage/kur_cov_top.sv
dv/coverage/kur_cov_engine.sv
dv/coverage/kur_cov_ctrl.sv
dv/coverage/kur_cov_regs.sv
dv/coverage/kur_cov_dma.sv
dv/coverage/kur_cov_prior.sv
dv/coverage/kur_cov_soft_output.sv
dv/coverage/kur_cov_bind_top.sv
dv/coverage/kur_cov_bind_engine.sv
dv/coverage/kur_cov_bind_ctrl.sv
dv/coverage/kur_cov_bind_dma.sv
dv/coverage/kur_cov_bind_prior.sv
dv/coverage/kur_cov_bind_soft_output.sv
