// Control cover point binds

bind kur_job kur_cov_ctrl u_cov_ctrl (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .abort_write_i(regs_to_job_i.abort_valid),
    .job_running_i(job_state_q == JobRun),
    .job_frozen_i(frozen_q || egress_commit_i),
    .job_active_i(active_q),
    .seq_match_i(regs_to_job_i.abort_seq == job_q.seq[AbortSeqW-1:0])
);

bind kur_regs kur_cov_regs u_cov_regs (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .status_write_i(sel(RegIrqStatus)),
    .status_set_i(irq_set != '0)
);
