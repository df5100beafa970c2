// Record and motion-field checks, bound into the output stage for simulation
bind tme_out_field tme_fv_field_check #(
    .DataBits(DataBits)
) u_field_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (start_i),
    .stop_i       (stop_i),
    .addr_i       (addr_i),
    .stride_i     (stride_i),
    .rows_i       (rows_i),
    .entries_i    (entries_i),
    .aw_i         (aw_o),
    .aw_valid_i   (aw_valid_o),
    .aw_ready_i   (aw_ready_i),
    .w_strb_i     (w_strb_o),
    .w_last_i     (w_last_o),
    .w_valid_i    (w_valid_o),
    .w_ready_i    (w_ready_i),
    .b_valid_i    (b_valid_i),
    .b_ready_i    (b_ready_o),
    .outstanding_i(outstanding_o),
    .idle_i       (idle_o)
);

bind tme_out tme_fv_record_check #(
    .RecordBeats(Cfg.RecordBeats)
) u_record_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_start_i(job_start_i),
    .abort_i    (abort_i),
    .tok_valid_i(tok_valid_i),
    .tok_ready_i(tok_ready_o),
    .tok_i      (tok_i),
    .tvalid_i   (rec_req_o.tvalid),
    .tready_i   (rec_rsp_i.tready),
    .tlast_i    (rec_req_o.tlast),
    .tdata_i    (rec_req_o.tdata),
    .job_end_i  (job_end_o)
);

bind tme_out tme_fv_progress_check #(
    .Bound(16 + Cfg.RecordBeats + 8)
) u_progress_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .take_i      (tok_take),
    .stop_i      (stop || job_start_i),
    .mark_ready_i(mark_have_q || mark_out_valid),
    .flowing_i   (rec_rsp_i.tready && aw_ready_i && w_ready_i && outstanding != 6'd32),
    .release_i   (|res_release_o)
);
