// Interrupt status, enable and the level interrupt of the register block
module tme_regs_int #(
    parameter int unsigned NumInt = 7
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumInt-1:0] set_i,
    input  logic [NumInt-1:0] clear_i,
    input  logic              enable_write_i,
    input  logic [NumInt-1:0] enable_i,
    output logic [NumInt-1:0] status_o,
    output logic [NumInt-1:0] enable_o,
    output logic              irq_o
);

  logic [NumInt-1:0] status_q;
  logic [NumInt-1:0] enable_q;
  logic [NumInt-1:0] status_d;
  logic [NumInt-1:0] enable_d;
  logic irq_q;

  // A set wins over a clear in the same cycle
  assign status_d = (status_q & ~clear_i) | set_i;
  assign enable_d = enable_write_i ? enable_i : enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      status_q <= status_d;
      enable_q <= enable_d;
      irq_q <= |(status_d & enable_d);
    end
  end

  assign status_o = status_q;
  assign enable_o = enable_q;
  assign irq_o = irq_q;

  // Assertions
  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(status_q & enable_q))
  else $error("tme_regs_int: irq_o differs from INT_STATUS and INT_ENABLE");

  a_set_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |set_i |=> |status_q)
  else $error("tme_regs_int: an event left no status bit");

endmodule
