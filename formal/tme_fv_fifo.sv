// Properties of tme_fifo, for the prover and the simulator
//
// One entry, picked by pick_i as it is pushed, is followed through the FIFO with the number of
// entries ahead of it. Because the pick is free, checking that entry covers every entry, so the
// output order equals the input order with nothing lost or duplicated.
module tme_fv_fifo #(
    parameter  int unsigned Depth     = 3,
    parameter  int unsigned Width     = 2,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             in_valid_i,
    input  logic [Width-1:0] in_data_i,
    input  logic             out_ready_i,
    input  logic             pick_i,
    output logic             in_ready_o,
    output logic             out_valid_o,
    output logic             checked_o
);

  localparam logic [CountBits-1:0] FullCount = CountBits'(Depth);

  logic [    Width-1:0] out_data;
  logic [CountBits-1:0] count;
  logic                 push;
  logic                 pop;
  logic [CountBits-1:0] model_count_q;
  logic                 tracked_q;
  logic [    Width-1:0] tracked_data_q;
  logic [CountBits-1:0] ahead_q;

  tme_fv_fifo_dut #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign checked_o = tracked_q && pop && ahead_q == '0 && !clear_i;

  // Reference count and the tracked entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      tracked_q <= 1'b0;
      tracked_data_q <= '0;
      ahead_q <= '0;
    end else if (clear_i) begin
      model_count_q <= '0;
      tracked_q <= 1'b0;
    end else begin
      model_count_q <= model_count_q + CountBits'(push) - CountBits'(pop);
      if (tracked_q && pop) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (!tracked_q && push && pick_i) begin
        tracked_q <= 1'b1;
        tracked_data_q <= in_data_i;
        ahead_q <= model_count_q - CountBits'(pop);
      end
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (count == model_count_q);
      assert (in_ready_o == (model_count_q != FullCount));
      assert (out_valid_o == (model_count_q != '0));
      assert (!tracked_q || ahead_q < model_count_q);
      assert (!checked_o || out_data == tracked_data_q);
    end
  end
`else
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count_q);

  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ready_o == (model_count_q != FullCount));

  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (model_count_q != '0));

  a_tracked_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_q |-> ahead_q < model_count_q);

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked_o |-> out_data == tracked_data_q);
`endif

endmodule
