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
    .turn_free_i(u_step.s0_free),
    .prior_i(prior),
    .tuple_i(tuple_size),
    .visit_i(u_step.s0_visit),
    .skip_i(u_step.s0_skip),
    .full_i(u_step.turn_next_full_i[u_step.s0_level]),
    .radius_i(u_step.turn_radius_i),
    .widen_i(u_step.path_widen_o[u_step.turn_q]),
    .turn_i(u_step.turn_q),
    .staged_i(u_step.start_valid_i),
    .last_valid_i(u_update.s5_q.valid),
    .last_path_i(u_update.s5_q.path)
);
