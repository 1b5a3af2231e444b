// A priori unit cover point bind

bind kur_prior kur_cov_prior u_cov_prior (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seek_i(state_q == StateSeek),
    .marker_i(marker),
    .accept_i(accept),
    .distance_i(distance),
    .full_i(full)
);
