// Progress checks of the search lanes, bound into the sequencer for simulation. The 64 cycles of
// tracker latency leave room for a reload of 32 rows, the evaluation passes, the SAD pipeline and
// the tracker stages, and a_track_in_time checks them.
bind tme_seq tme_fv_seq_check #(
    .SadPasses(Cfg.SadPasses),
    .Latency  (64),
    .Overhead (16)
) u_seq_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_start_i  (job_start_i),
    .abort_i      (abort_i),
    .budget_i     (job_i.budget),
    .start_valid_i(start_valid_o),
    .start_ready_i(start_ready_i),
    .cmd_valid_i  (cmd_valid_o),
    .cmd_ready_i  (cmd_ready_i),
    .cmd_i        (cmd_o),
    .track_valid_i(track_valid_i),
    .track_unit_i (track_unit_i),
    .end_valid_i  (end_valid_o),
    .end_ready_i  (end_ready_i),
    .done_valid_i (done_valid_o)
);
