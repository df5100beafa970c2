// Two-entry skid buffer
//
// Both the output valid and the input ready come from flops, which breaks the timing path of a
// valid/ready channel in both directions at full throughput. When the output stalls, the beat that
// was accepted in the same cycle waits in the skid entry and the input stops for one cycle.
module tme_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q;
  logic skid_valid_q;
  T out_data_q;
  T skid_data_q;
  logic out_free;

  assign in_ready_o = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign out_free = out_ready_i || !out_valid_q;

  // Valid flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || in_valid_i;
      skid_valid_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Data
  always_ff @(posedge clk_i) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (in_valid_i) begin
        out_data_q <= in_data_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_free && in_valid_i && in_ready_o) begin
      skid_data_q <= in_data_i;
    end
  end

  // Checks
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}))
  else $error("tme_skid: unknown valid or ready");

  a_skid_behind_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q)
  else $error("tme_skid: skid entry full with the output empty");

  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ))
  else $error("tme_skid: input dropped or changed while stalled");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("tme_skid: output dropped or changed while stalled");

endmodule
