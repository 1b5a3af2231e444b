// Soft-output cover point bind

bind kur_soft_output kur_cov_soft_output u_cov_soft_output (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_i(job_i),
    .record_out_i(rob_wr_valid_o)
);
