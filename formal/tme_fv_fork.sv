// Lane forks and joins of tme_top, with the units around them cut away
module tme_fv_fork
  import tme_pkg::*;
#(
    localparam int unsigned Lanes = TmeCfgLarge.Lanes,
    localparam int unsigned TokenDepth = 2
) (
    input logic        clk_i,
    input logic        rst_ni,
    input apb_req_t    apb_req_i,
    input axi256_rsp_t axi_rsp_i,
    input rec_rsp_t    rec_rsp_i,
    input logic        search_pick_i,
    input logic        refine_pick_i
);

  logic                   job_start;
  logic                   abort;
  logic       [      1:0] num_refs;
  logic       [      1:0] num_refs_q;

  logic                   fetch_valid;
  logic                   fetch_ready;
  ctu_token_t             fetch_token;
  logic       [Lanes-1:0] search_valid;
  logic       [Lanes-1:0] search_ready;
  ctu_token_t             search_token;
  logic       [Lanes-1:0] search_done_valid;
  logic       [Lanes-1:0] search_done_ready;
  ctu_token_t [Lanes-1:0] search_done_token;
  logic                   searched_valid;
  logic                   searched_ready;
  ctu_token_t             searched_token;
  logic                   search_empty;

  logic       [Lanes-1:0] refine_valid;
  logic       [Lanes-1:0] refine_ready;
  ctu_token_t             refine_token;
  logic       [Lanes-1:0] refine_done_valid;
  logic       [Lanes-1:0] refine_done_ready;
  ctu_token_t [Lanes-1:0] refine_done_token;
  logic                   refined_valid;
  logic                   refined_ready;
  ctu_token_t             refined_token;
  logic                   refine_empty;

  tme_fv_fork_dut u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .apb_req_i          (apb_req_i),
      .axi_rsp_i          (axi_rsp_i),
      .rec_rsp_i          (rec_rsp_i),
      .job_start_o        (job_start),
      .abort_o            (abort),
      .num_refs_o         (num_refs),
      .fetch_valid_o      (fetch_valid),
      .fetch_ready_o      (fetch_ready),
      .fetch_token_o      (fetch_token),
      .search_valid_o     (search_valid),
      .search_ready_o     (search_ready),
      .search_token_o     (search_token),
      .search_done_valid_o(search_done_valid),
      .search_done_ready_o(search_done_ready),
      .search_done_token_o(search_done_token),
      .searched_valid_o   (searched_valid),
      .searched_ready_o   (searched_ready),
      .searched_token_o   (searched_token),
      .refine_valid_o     (refine_valid),
      .refine_ready_o     (refine_ready),
      .refine_token_o     (refine_token),
      .refine_done_valid_o(refine_done_valid),
      .refine_done_ready_o(refine_done_ready),
      .refine_done_token_o(refine_done_token),
      .refined_valid_o    (refined_valid),
      .refined_ready_o    (refined_ready),
      .refined_token_o    (refined_token)
  );

  // Fetch to search
  tme_fv_fork_check #(
      .Lanes(Lanes),
      .Depth(TokenDepth)
  ) u_search_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pick_i      (search_pick_i),
      .job_start_i (job_start),
      .abort_i     (abort),
      .num_refs_i  (num_refs),
      .in_valid_i  (fetch_valid),
      .in_ready_i  (fetch_ready),
      .in_token_i  (fetch_token),
      .lane_valid_i(search_valid),
      .lane_ready_i(search_ready),
      .lane_token_i(search_token),
      .done_valid_i(search_done_valid),
      .done_ready_i(search_done_ready),
      .done_token_i(search_done_token),
      .join_valid_i(searched_valid),
      .join_ready_i(searched_ready),
      .join_token_i(searched_token),
      .empty_o     (search_empty),
      .checked_o   ()
  );

  // Search to refinement
  tme_fv_fork_check #(
      .Lanes(Lanes),
      .Depth(TokenDepth)
  ) u_refine_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pick_i      (refine_pick_i),
      .job_start_i (job_start),
      .abort_i     (abort),
      .num_refs_i  (num_refs),
      .in_valid_i  (searched_valid),
      .in_ready_i  (searched_ready),
      .in_token_i  (searched_token),
      .lane_valid_i(refine_valid),
      .lane_ready_i(refine_ready),
      .lane_token_i(refine_token),
      .done_valid_i(refine_done_valid),
      .done_ready_i(refine_done_ready),
      .done_token_i(refine_done_token),
      .join_valid_i(refined_valid),
      .join_ready_i(refined_ready),
      .join_token_i(refined_token),
      .empty_o     (refine_empty),
      .checked_o   ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_refs_q <= '0;
    end else begin
      num_refs_q <= num_refs;
    end
  end

  // The register file holds the job stable while it runs and starts a job only when the
  // pipeline is empty, the window fetches only for a job, and the lanes of a stage finish CTUs
  // in the order they took them. The simulator checks each of these in the checker.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (!rst_ni) begin
      assume (num_refs == '0);
    end else if (job_start) begin
      assume (num_refs inside {2'd1, 2'd2} && search_empty && refine_empty);
    end else begin
      assume (num_refs == num_refs_q);
    end
    if (num_refs == '0) assume (!fetch_valid);
    if (num_refs == 2'd2 && search_done_valid == '1) begin
      assume (search_done_token[1] == search_done_token[0]);
    end
    if (num_refs == 2'd2 && refine_done_valid == '1) begin
      assume (refine_done_token[1] == refine_done_token[0]);
    end
  end

endmodule
