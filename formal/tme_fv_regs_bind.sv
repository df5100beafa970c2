// Job queue and PUSH checks, bound into the register block for simulation
bind tme_regs_queue tme_fv_queue_check #(
    .Width($bits(entry_i)),
    .Depth(Depth)
) u_queue_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .entry_i(entry_i),
    .pop_i  (pop_i),
    .valid_i(valid_o),
    .head_i (head_o),
    .count_i(count_o),
    .full_i (full_o)
);

bind tme_regs tme_fv_push_check u_push_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .psel_i    (apb_req_i.psel),
    .penable_i (apb_req_i.penable),
    .pwrite_i  (apb_req_i.pwrite),
    .paddr_i   (apb_req_i.paddr[11:0]),
    .pready_i  (apb_rsp_o.pready),
    .pslverr_i (apb_rsp_o.pslverr),
    .count_i   (queue_count),
    .push_i    (queue_push),
    .overflow_i(int_status[4])
);
