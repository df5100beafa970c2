// tme_fork and tme_join in one lane stage, with the lanes and the units around them left free
module tme_fv_fork
  import tme_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned Depth = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   job_start_i,
    input logic                   abort_i,
    input logic       [      1:0] num_refs_i,
    input logic                   in_valid_i,
    input ctu_token_t             in_token_i,
    input logic       [Lanes-1:0] lane_ready_i,
    input logic       [Lanes-1:0] done_valid_i,
    input ctu_token_t [Lanes-1:0] done_token_i,
    input logic                   join_ready_i,
    input logic                   pick_i
);

  logic                   in_ready;
  logic       [Lanes-1:0] lane_valid;
  ctu_token_t             lane_token;
  logic       [Lanes-1:0] done_ready;
  logic                   join_valid;
  ctu_token_t             join_token;
  logic                   empty;
  logic       [      1:0] num_refs_q;

  tme_fv_fork_dut #(
      .Lanes(Lanes),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .num_refs_i  (num_refs_i),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready),
      .in_token_i  (in_token_i),
      .lane_valid_o(lane_valid),
      .lane_ready_i(lane_ready_i),
      .lane_token_o(lane_token),
      .done_valid_i(done_valid_i),
      .done_ready_o(done_ready),
      .done_token_i(done_token_i),
      .join_valid_o(join_valid),
      .join_ready_i(join_ready_i),
      .join_token_o(join_token)
  );

  tme_fv_fork_check #(
      .Lanes(Lanes),
      .Depth(Depth)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pick_i      (pick_i),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .num_refs_i  (num_refs_i),
      .in_valid_i  (in_valid_i),
      .in_ready_i  (in_ready),
      .in_token_i  (in_token_i),
      .lane_valid_i(lane_valid),
      .lane_ready_i(lane_ready_i),
      .lane_token_i(lane_token),
      .done_valid_i(done_valid_i),
      .done_ready_i(done_ready),
      .done_token_i(done_token_i),
      .join_valid_i(join_valid),
      .join_ready_i(join_ready_i),
      .join_token_i(join_token),
      .empty_o     (empty),
      .checked_o   ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_refs_q <= '0;
    end else begin
      num_refs_q <= num_refs_i;
    end
  end

  // The register file holds the job stable while it runs and starts a job only when the
  // pipeline is empty, the window fetches only for a job, and the lanes of a stage finish CTUs
  // in the order they took them. The simulator checks each of these in the checker bound into
  // the top level.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (!rst_ni) begin
      assume (num_refs_i == '0);
    end else if (job_start_i) begin
      assume (int'(num_refs_i) inside {[1 : Lanes]} && empty);
    end else begin
      assume (num_refs_i == num_refs_q);
    end
    if (num_refs_i == '0) assume (!in_valid_i);
    for (int lane = 1; lane < Lanes; lane++) begin
      if (int'(num_refs_i) > lane && done_valid_i[lane] && done_valid_i[0]) begin
        assume (done_token_i[lane] == done_token_i[0]);
      end
    end
  end

endmodule
