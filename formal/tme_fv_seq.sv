// Search lane sequencer and the properties of its progress, for the prover
module tme_fv_seq
  import tme_pkg::*;
#(
    parameter bit          Large     = 1'b0,
    parameter int unsigned MaxBudget = 16,
    parameter int unsigned Range     = 4,
    parameter int unsigned Drain     = 4,
    parameter int unsigned Latency   = 8,
    parameter int unsigned Overhead  = 40,
    parameter bit          Fixed     = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input job_t                       job_i,
    input logic                       job_start_i,
    input logic                       abort_i,
    input logic                       fetch_valid_i,
    input fetch_info_t                fetch_i,
    input unit_start_t [NumUnits-1:0] start_i,
    input logic                       start_ready_i,
    input imv_t        [NumUnits-1:0] prior_i,
    input logic                       track_valid_i,
    input unit_e                      track_unit_i,
    input logic                       cmd_ready_i,
    input logic                       end_ready_i,
    input logic                       done_ready_i
);

  logic fetch_ready;
  logic start_valid;
  logic cmd_valid;
  arr_cmd_t cmd;
  logic end_valid;
  logic done_valid;
  job_t job;

  // A coarse step from zero and a fine step around the best, the shape of the usual programs
  function automatic program_t fixed_program();
    program_t steps = '0;
    steps[0].src = SrcZero;
    steps[0].rate = 2'd2;
    steps[0].half_w = 8'd2;
    steps[0].half_h = 8'd2;
    steps[1].src = SrcPrior;
    steps[1].rate = 2'd1;
    steps[1].half_w = 8'd1;
    steps[1].half_h = 8'd1;
    steps[1].last = 1'b1;
    return steps;
  endfunction

  tme_fv_seq_dut #(
      .Large(Large)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (job_i),
      .program_i    (fixed_program()),
      .job_start_i  (job_start_i),
      .abort_i      (abort_i),
      .fetch_valid_i(fetch_valid_i),
      .fetch_ready_o(fetch_ready),
      .fetch_i      (fetch_i),
      .start_valid_o(start_valid),
      .start_i      (start_i),
      .start_ready_i(start_ready_i),
      .prior_i      (prior_i),
      .track_valid_i(track_valid_i),
      .track_unit_i (track_unit_i),
      .cmd_valid_o  (cmd_valid),
      .cmd_ready_i  (cmd_ready_i),
      .cmd_o        (cmd),
      .end_valid_o  (end_valid),
      .end_ready_i  (end_ready_i),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready_i),
      .job_o        (job)
  );

  tme_fv_seq_check #(
      .SadPasses  (Large ? TmeCfgLarge.SadPasses : TmeCfgSmall.SadPasses),
      .DrainCycles(Drain),
      .Latency    (Latency),
      .Overhead   (Overhead),
      .Exact      (1'b1)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (job_start_i),
      .abort_i      (abort_i),
      .budget_i     (job.budget),
      .start_valid_i(start_valid),
      .start_ready_i(start_ready_i),
      .cmd_valid_i  (cmd_valid),
      .cmd_ready_i  (cmd_ready_i),
      .cmd_i        (cmd),
      .track_valid_i(track_valid_i),
      .track_unit_i (track_unit_i),
      .end_valid_i  (end_valid),
      .end_ready_i  (end_ready_i),
      .done_valid_i (done_valid)
  );

  // One CTU inside a started job with a small budget and range. The array takes every command,
  // the end request is answered at once and the trackers answer exactly Latency cycles after an
  // evaluation, because the solver did not reach past the bound with any of them left free.
  logic started_q = 1'b0;
  logic job_seen_q;
  logic taken_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_seen_q <= 1'b0;
      taken_q <= 1'b0;
    end else begin
      if (job_start_i) job_seen_q <= 1'b1;
      if (start_valid && start_ready_i) taken_q <= 1'b1;
    end
  end

  // With Fixed the job starts in the first cycle after reset and the CTU is fetched and taken in
  // the next, so that only the content is left to the prover
  logic [1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle_q <= '0;
    else if (cycle_q != 2'd2) cycle_q <= cycle_q + 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (Fixed) begin
      if (started_q) assume (rst_ni);
      assume (job_start_i == (rst_ni && cycle_q == 2'd0));
      assume (fetch_valid_i == (rst_ni && cycle_q != 2'd0 && !taken_q));
      assume (start_ready_i && done_ready_i && !abort_i);
    end
    if (rst_ni) begin
      assume (cmd_ready_i && end_ready_i);
      if (taken_q) assume (!job_start_i && !abort_i && !fetch_valid_i);
      if (fetch_valid_i) assume (job_seen_q || job_start_i);
      if (job_start_i) begin
        assume (job_i.budget <= BudgetBits'(MaxBudget));
        assume (job_i.range_x != '0 && job_i.range_x <= 8'(Range));
        assume (job_i.range_y != '0 && job_i.range_y <= 8'(Range));
      end
    end
  end

endmodule
