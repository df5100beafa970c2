// Job queue and its properties, for the prover
module tme_fv_queue #(
    parameter  int unsigned Depth     = 4,
    parameter  int unsigned Width     = 2,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [Width-1:0] entry_i,
    input logic             pop_i
);

  logic valid;
  logic [Width-1:0] head;
  logic [CountBits-1:0] count;
  logic full;

  tme_fv_queue_dut #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .entry_i(entry_i),
      .pop_i  (pop_i),
      .valid_o(valid),
      .head_o (head),
      .count_o(count),
      .full_o (full)
  );

  tme_fv_queue_check #(
      .Width(Width),
      .Depth(Depth)
  ) u_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .entry_i(entry_i),
      .pop_i  (pop_i),
      .valid_i(valid),
      .head_i (head),
      .count_i(count),
      .full_i (full)
  );

endmodule
