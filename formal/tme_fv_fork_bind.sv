// Fork and join checks of the lanes, bound into the top level for simulation
bind tme_top tme_fv_fork_check #(
    .Lanes(Lanes),
    .Depth(TokenDepth)
) u_search_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pick_i      (fetch.token.ctu_x[0]),
    .job_start_i (job_start),
    .abort_i     (abort),
    .num_refs_i  (job.num_refs),
    .in_valid_i  (fetch_valid),
    .in_ready_i  (fetch_ready),
    .in_token_i  (fetch.token),
    .lane_valid_i(lane_fetch_valid),
    .lane_ready_i(lane_fetch_ready),
    .lane_token_i(fetch_q.token),
    .done_valid_i(done_valid),
    .done_ready_i(done_ready),
    .done_token_i(done_token),
    .join_valid_i(searched_valid),
    .join_ready_i(searched_ready),
    .join_token_i(searched.token),
    .empty_o     (),
    .checked_o   ()
);

bind tme_top tme_fv_fork_check #(
    .Lanes(Lanes),
    .Depth(TokenDepth)
) u_refine_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pick_i      (searched.token.ctu_x[0]),
    .job_start_i (job_start),
    .abort_i     (abort),
    .num_refs_i  (job.num_refs),
    .in_valid_i  (searched_valid),
    .in_ready_i  (searched_ready),
    .in_token_i  (searched.token),
    .lane_valid_i(fme_tok_valid),
    .lane_ready_i(fme_tok_ready),
    .lane_token_i(out_ctu.token),
    .done_valid_i(fme_out_valid),
    .done_ready_i(fme_out_ready),
    .done_token_i(fme_out_tok),
    .join_valid_i(refined_valid),
    .join_ready_i(refined_ready),
    .join_token_i(refined.token),
    .empty_o     (),
    .checked_o   ()
);
