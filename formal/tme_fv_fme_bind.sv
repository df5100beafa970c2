// Refinement progress checks, bound into every lane's tme_fme for simulation. The bounds are the
// refinement cycles per CTU and lane of the design description, measured in the unit testbench.
bind tme_fme tme_fv_fme_check #(
    .Lane             (Lane),
    .Slots            (Slots),
    .Bi               (Cfg.Bi),
    .CopyCycles       (Cfg.Bi ? 341 : 173),
    .RefineCycles     (Cfg.Bi ? 2843 : 9365),
    .FinalCycles      (1272),
    .RefineFinalCycles(2949)
) u_fme_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_i       (job_i),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .tok_valid_i (tok_valid_i),
    .tok_ready_i (tok_ready_o),
    .out_valid_i (out_valid_o),
    .bi_valid_i  (bi_valid_o),
    .bi_ready_i  (bi_ready_i),
    .ref_rd_en_i (ref_rd_en_o),
    .ref_rd_gnt_i(ref_rd_gnt_i),
    .src_rd_en_i (src_rd_en_o),
    .src_rd_gnt_i(src_rd_gnt_i)
);
