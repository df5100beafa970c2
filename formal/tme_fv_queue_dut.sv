// tme_regs_queue with a narrow entry behind plain ports
module tme_fv_queue_dut #(
    parameter  int unsigned Depth     = 4,
    parameter  int unsigned Width     = 2,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 push_i,
    input  logic [    Width-1:0] entry_i,
    input  logic                 pop_i,
    output logic                 valid_o,
    output logic [    Width-1:0] head_o,
    output logic [CountBits-1:0] count_o,
    output logic                 full_o
);

  typedef logic [Width-1:0] entry_t;

  tme_regs_queue #(
      .entry_t(entry_t),
      .Depth  (Depth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .entry_i(entry_i),
      .pop_i  (pop_i),
      .valid_o(valid_o),
      .head_o (head_o),
      .count_o(count_o),
      .full_o (full_o)
  );

endmodule
