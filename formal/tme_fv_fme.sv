// Refinement lane and the properties of its progress, for the prover
module tme_fv_fme
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter  bit          Large             = 1'b0,
    parameter  bit          Refine            = 1'b1,
    parameter  bit          Final             = 1'b0,
    parameter  int unsigned CopyCycles        = 173,
    parameter  int unsigned RefineCycles      = 9365,
    parameter  int unsigned FinalCycles       = 0,
    parameter  int unsigned RefineFinalCycles = 0,
    localparam tme_cfg_t    Cfg               = Large ? TmeCfgLarge : TmeCfgSmall,
    localparam int unsigned Slots             = Cfg.FmeRate / 64,
    localparam int unsigned Bits              = Cfg.SampleBits
) (
    input logic                                              clk_i,
    input job_t                                              job_i,
    input ctu_token_t                                        tok_i,
    input search_info_t                                      info_i,
    input mark_t                                             mark_i,
    input pu_result_t                                        up_res_i,
    input logic         [Slots-1:0][PatchSide-1:0][Bits-1:0] ref_rd_data_i,
    input logic         [Slots-1:0][BlockSide-1:0][Bits-1:0] src_rd_data_i,
    input logic                                              out_ready_i,
    input logic                                              res_release_i
);

  logic rst_n;
  job_t job;
  job_t job_held;
  logic job_start;
  mark_t mark;
  logic mark_valid;
  logic tok_valid;
  logic tok_ready;
  logic [Slots-1:0] ref_rd_en;
  logic [Slots-1:0] src_rd_en;
  logic out_valid;
  logic bi_valid;

  // Every read is granted at once and tme_bi is always ready
  tme_fv_fme_dut #(
      .Large(Large)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .job_i        (job),
      .job_start_i  (job_start),
      .abort_i      (1'b0),
      .tok_valid_i  (tok_valid),
      .tok_ready_o  (tok_ready),
      .tok_i        (tok_i),
      .info_i       (info_i),
      .mark_valid_i (mark_valid),
      .mark_i       (mark),
      .up_res_i     (up_res_i),
      .ref_rd_en_o  (ref_rd_en),
      .ref_rd_gnt_i (ref_rd_en),
      .ref_rd_data_i(ref_rd_data_i),
      .src_rd_en_o  (src_rd_en),
      .src_rd_gnt_i (src_rd_en),
      .src_rd_data_i(src_rd_data_i),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready_i),
      .res_release_i(res_release_i),
      .bi_valid_o   (bi_valid),
      .bi_ready_i   (1'b1),
      .job_o        (job_held)
  );

  tme_fv_fme_check #(
      .Lane             (0),
      .Slots            (Slots),
      .Bi               (Cfg.Bi),
      .CopyCycles       (CopyCycles),
      .RefineCycles     (RefineCycles),
      .FinalCycles      (FinalCycles),
      .RefineFinalCycles(RefineFinalCycles),
      .Exact            (1'b1)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .job_i       (job_held),
      .job_start_i (job_start),
      .abort_i     (1'b0),
      .tok_valid_i (tok_valid),
      .tok_ready_i (tok_ready),
      .out_valid_i (out_valid),
      .bi_valid_i  (bi_valid),
      .bi_ready_i  (1'b1),
      .ref_rd_en_i (ref_rd_en),
      .ref_rd_gnt_i(ref_rd_en),
      .src_rd_en_i (src_rd_en),
      .src_rd_gnt_i(src_rd_en)
  );

  // Reset in the first cycle, one job with the flags of the task in the next, its CTU's mark in
  // the cycle after and the token from then on. Only the content is left to the prover, so its
  // frames stay small.
  logic started_q = 1'b0;
  logic [1:0] cycle_q;
  logic taken_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assign rst_n = started_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      taken_q <= 1'b0;
    end else begin
      if (cycle_q != 2'd2) cycle_q <= cycle_q + 1'b1;
      if (tok_valid && tok_ready) taken_q <= 1'b1;
    end
  end

  assign job_start  = rst_n && cycle_q == 2'd0;
  assign mark_valid = rst_n && cycle_q == 2'd1;
  assign tok_valid  = rst_n && cycle_q == 2'd2 && !taken_q;

  always_comb begin
    job = job_i;
    job.num_refs = 2'd1;
    job.refine = Refine;
    job.bi = Final;
    mark = mark_i;
    mark.ctu_x = tok_i.ctu_x;
    mark.ctu_y = tok_i.ctu_y;
  end

endmodule
