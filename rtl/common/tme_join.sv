// Join of several lanes into one valid/ready channel
//
// The output is valid once every enabled lane is valid and at least one lane is enabled, and its
// pop releases all enabled lanes in the same cycle. The data of the lanes is merged by the user.
module tme_join #(
    parameter int unsigned Lanes = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Lanes-1:0] enabled_i,
    input  logic [Lanes-1:0] in_valid_i,
    output logic [Lanes-1:0] in_ready_o,
    output logic             out_valid_o,
    input  logic             out_ready_i
);

  assign out_valid_o = (|enabled_i) && (&(in_valid_i | ~enabled_i));
  assign in_ready_o  = {Lanes{out_valid_o && out_ready_i}} & enabled_i;

  // Checks
  a_release_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_ready_o & ~in_valid_i) == '0)
  else $error("tme_join: lane released without a valid");

  a_release_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ready_o != '0 |-> in_ready_o == enabled_i)
  else $error("tme_join: lanes released apart");

endmodule
