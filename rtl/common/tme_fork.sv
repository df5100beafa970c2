// Fork of one valid/ready channel to several lanes
//
// Every enabled lane takes the input once, in any cycle and order, and a lane that has taken it
// is masked until the last enabled lane takes it too, which pops the input. A clear forgets what
// was taken; a job start and an abort use it.
module tme_fork #(
    parameter int unsigned Lanes = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic [Lanes-1:0] enabled_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    output logic [Lanes-1:0] out_valid_o,
    input  logic [Lanes-1:0] out_ready_i
);

  logic [Lanes-1:0] taken_q;
  logic [Lanes-1:0] take;

  assign out_valid_o = {Lanes{in_valid_i}} & enabled_i & ~taken_q;
  assign take = out_valid_o & out_ready_i;
  assign in_ready_o = in_valid_i && (|enabled_i) && (&(taken_q | take | ~enabled_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (clear_i || in_ready_o) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q | take;
    end
  end

  // Checks
  a_ready_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o |-> in_valid_i)
  else $error("tme_fork: input popped without a valid");

  a_enabled_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_valid_o & ~enabled_i) == '0)
  else $error("tme_fork: offer to a disabled lane");

  a_taken_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (taken_q & ~enabled_i) == '0)
  else $error("tme_fork: disabled lane marked as taken");

  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o && !clear_i |=> in_valid_i)
  else $error("tme_fork: input dropped before every lane took it");

endmodule
