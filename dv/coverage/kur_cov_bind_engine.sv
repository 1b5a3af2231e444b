// Engine cover point bind

bind kur_tse kur_cov_engine u_cov_engine (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_i(job_i),
    .end_i(s0_end),
    .found_i(s0_found),
    .at_cap_i(nodes_q[turn_q] == cap_q[turn_q]),
    .abort_i(abort_q[turn_q] || abort_i),
    .has_leaf_i(hyp_valid_q[turn_q]),
    .has_counter_i(fifo_in.head.has_counter),
    .fifo_ready_i(fifo_in_ready)
);
