// Engine cover point bind

bind kur_tse kur_cov_engine u_cov_engine (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_i(job_i),
    .end_i(u_step.s0_end),
    .found_i(u_step.s0_found),
    .at_cap_i(u_step.nodes_q[u_step.turn_q] == u_step.cap_q[u_step.turn_q]),
    .abort_i(u_step.abort_q[u_step.turn_q] || abort_i),
    .has_leaf_i(u_update.hyp_valid_q[u_step.turn_q]),
    .has_counter_i(u_record.fifo_in.head.has_counter),
    .fifo_ready_i(record_ready),
    .start_pending_i(u_step.start_pending_q),
    .turn_free_i(u_step.s0_free)
);
