// tme_top of the large build with the signals of its lane forks and joins brought out
module tme_fv_fork_dut
  import tme_pkg::*;
#(
    localparam int unsigned Lanes = TmeCfgLarge.Lanes
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  apb_req_t                apb_req_i,
    input  axi256_rsp_t             axi_rsp_i,
    input  rec_rsp_t                rec_rsp_i,
    output logic                    job_start_o,
    output logic                    abort_o,
    output logic        [      1:0] num_refs_o,
    // Fetched CTUs to the search lanes
    output logic                    fetch_valid_o,
    output logic                    fetch_ready_o,
    output ctu_token_t              fetch_token_o,
    output logic        [Lanes-1:0] search_valid_o,
    output logic        [Lanes-1:0] search_ready_o,
    output ctu_token_t              search_token_o,
    output logic        [Lanes-1:0] search_done_valid_o,
    output logic        [Lanes-1:0] search_done_ready_o,
    output ctu_token_t  [Lanes-1:0] search_done_token_o,
    output logic                    searched_valid_o,
    output logic                    searched_ready_o,
    output ctu_token_t              searched_token_o,
    // Searched CTUs to the refinement lanes
    output logic        [Lanes-1:0] refine_valid_o,
    output logic        [Lanes-1:0] refine_ready_o,
    output ctu_token_t              refine_token_o,
    output logic        [Lanes-1:0] refine_done_valid_o,
    output logic        [Lanes-1:0] refine_done_ready_o,
    output ctu_token_t  [Lanes-1:0] refine_done_token_o,
    output logic                    refined_valid_o,
    output logic                    refined_ready_o,
    output ctu_token_t              refined_token_o
);

  apb_rsp_t apb_rsp;
  axi256_req_t axi_req;
  rec_req_t rec_req;
  logic irq;

  tme_top #(
      .Cfg      (TmeCfgLarge),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(axi256_req_t),
      .axi_rsp_t(axi256_rsp_t),
      .rec_req_t(rec_req_t),
      .rec_rsp_t(rec_rsp_t)
  ) u_top (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp_i),
      .rec_req_o(rec_req),
      .rec_rsp_i(rec_rsp_i),
      .irq_o    (irq)
  );

  assign job_start_o = u_top.job_start;
  assign abort_o = u_top.abort;
  assign num_refs_o = u_top.job.num_refs;

  assign fetch_valid_o = u_top.fetch_valid;
  assign fetch_ready_o = u_top.fetch_ready;
  assign fetch_token_o = u_top.fetch.token;
  assign search_valid_o = u_top.lane_fetch_valid;
  assign search_ready_o = u_top.lane_fetch_ready;
  assign search_token_o = u_top.fetch_q.token;
  assign search_done_valid_o = u_top.done_valid;
  assign search_done_ready_o = u_top.done_ready;
  assign search_done_token_o = u_top.done_token;
  assign searched_valid_o = u_top.searched_valid;
  assign searched_ready_o = u_top.searched_ready;
  assign searched_token_o = u_top.searched.token;

  assign refine_valid_o = u_top.fme_tok_valid;
  assign refine_ready_o = u_top.fme_tok_ready;
  assign refine_token_o = u_top.out_ctu.token;
  assign refine_done_valid_o = u_top.fme_out_valid;
  assign refine_done_ready_o = u_top.fme_out_ready;
  assign refine_done_token_o = u_top.fme_out_tok;
  assign refined_valid_o = u_top.refined_valid;
  assign refined_ready_o = u_top.refined_ready;
  assign refined_token_o = u_top.refined.token;

endmodule
