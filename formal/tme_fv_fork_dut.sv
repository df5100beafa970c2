// One lane stage as tme_top builds it: token FIFO, tme_fork to the lanes and tme_join back
module tme_fv_fork_dut
  import tme_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned Depth = 2
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   job_start_i,
    input  logic                   abort_i,
    input  logic       [      1:0] num_refs_i,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  ctu_token_t             in_token_i,
    output logic       [Lanes-1:0] lane_valid_o,
    input  logic       [Lanes-1:0] lane_ready_i,
    output ctu_token_t             lane_token_o,
    input  logic       [Lanes-1:0] done_valid_i,
    output logic       [Lanes-1:0] done_ready_o,
    input  ctu_token_t [Lanes-1:0] done_token_i,
    output logic                   join_valid_o,
    input  logic                   join_ready_i,
    output ctu_token_t             join_token_o
);

  logic [Lanes-1:0] enabled;
  logic queue_valid;
  logic queue_ready;
  logic [$clog2(Depth+1)-1:0] count;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      enabled[lane] = lane < int'(num_refs_i);
    end
  end

  tme_fifo #(
      .T    (ctu_token_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_token_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (lane_token_o),
      .count_o    (count)
  );

  tme_fork #(
      .Lanes(Lanes)
  ) u_fork (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_start_i || abort_i),
      .enabled_i  (enabled),
      .in_valid_i (queue_valid),
      .in_ready_o (queue_ready),
      .out_valid_o(lane_valid_o),
      .out_ready_i(lane_ready_i)
  );

  tme_join #(
      .Lanes(Lanes)
  ) u_join (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enabled_i  (enabled),
      .in_valid_i (done_valid_i),
      .in_ready_o (done_ready_o),
      .out_valid_o(join_valid_o),
      .out_ready_i(join_ready_i)
  );

  assign join_token_o = done_token_i[0];

  logic unused_count;
  assign unused_count = ^count;

endmodule
