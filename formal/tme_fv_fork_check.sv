// Properties of one lane fork and join of tme_top, for the prover and the simulator
//
// Every CTU pushed into the stage's FIFO goes to every enabled lane exactly once and in order.
// One CTU, picked as it is pushed, is followed with the number of CTUs ahead of it for each lane.
// Its token is enough to tell it apart, because the FIFO that carries the rest has a proof of its
// own. The joined CTU is pushed exactly when every enabled lane has finished it, and it releases
// all of them together.
module tme_fv_fork_check
  import tme_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned Depth = 2
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   pick_i,
    input  logic                   job_start_i,
    input  logic                   abort_i,
    input  logic       [      1:0] num_refs_i,
    input  logic                   in_valid_i,
    input  logic                   in_ready_i,
    input  ctu_token_t             in_token_i,
    input  logic       [Lanes-1:0] lane_valid_i,
    input  logic       [Lanes-1:0] lane_ready_i,
    input  ctu_token_t             lane_token_i,
    input  logic       [Lanes-1:0] done_valid_i,
    input  logic       [Lanes-1:0] done_ready_i,
    input  ctu_token_t [Lanes-1:0] done_token_i,
    input  logic                   join_valid_i,
    input  logic                   join_ready_i,
    input  ctu_token_t             join_token_i,
    output logic                   empty_o,
    output logic                   checked_o
);

  localparam int unsigned CountBits = $clog2(Depth + 2);

  typedef logic [CountBits-1:0] count_t;

  logic [Lanes-1:0] enabled;
  logic push;
  logic [Lanes-1:0] take;
  logic [Lanes-1:0] take_own;
  logic join_fire;
  logic all_done;
  logic offer_ok;
  logic lanes_close;
  count_t most;

  count_t [Lanes-1:0] pending_q;
  logic tracked_q;
  ctu_token_t tracked_token_q;
  count_t [Lanes-1:0] ahead_q;
  logic [Lanes-1:0] taken_q;

  assign push = in_valid_i && in_ready_i;
  assign take = lane_valid_i & lane_ready_i;
  assign join_fire = join_valid_i && join_ready_i;

  always_comb begin
    most = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      enabled[lane] = lane < int'(num_refs_i);
      if (enabled[lane] && pending_q[lane] > most) most = pending_q[lane];
    end
  end

  always_comb begin
    all_done = enabled != '0;
    offer_ok = 1'b1;
    lanes_close = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      take_own[lane] = tracked_q && take[lane] && !taken_q[lane] && ahead_q[lane] == '0;
      if (enabled[lane] && !done_valid_i[lane]) all_done = 1'b0;
      if (lane_valid_i[lane] != (enabled[lane] && most != '0 && pending_q[lane] == most)) begin
        offer_ok = 1'b0;
      end
      if (enabled[lane] && pending_q[lane] + 1'b1 < most) lanes_close = 1'b0;
    end
  end

  assign empty_o   = pending_q == '0;
  assign checked_o = |take_own;

  // Tokens per lane and the tracked token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      tracked_q <= 1'b0;
      tracked_token_q <= '0;
      ahead_q <= '0;
      taken_q <= '0;
    end else if (abort_i) begin
      pending_q <= '0;
      tracked_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        pending_q[lane] <= pending_q[lane] + count_t'(push && enabled[lane]) - count_t'(take[lane]);
      end

      if (tracked_q) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (take_own[lane]) begin
            taken_q[lane] <= 1'b1;
          end else if (take[lane] && !taken_q[lane]) begin
            ahead_q[lane] <= ahead_q[lane] - 1'b1;
          end
        end
        if (&(taken_q | take_own)) tracked_q <= 1'b0;
      end else if (push && pick_i) begin
        tracked_q <= 1'b1;
        tracked_token_q <= in_token_i;
        for (int lane = 0; lane < Lanes; lane++) begin
          ahead_q[lane] <= pending_q[lane] - count_t'(take[lane]);
          taken_q[lane] <= !enabled[lane];
        end
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        assert (!lane_valid_i[lane] || enabled[lane]);
        assert (!take[lane] || pending_q[lane] != '0);
        assert (!take_own[lane] || lane_token_i == tracked_token_q);
        assert (!done_ready_i[lane] || done_valid_i[lane] && enabled[lane]);
        assert (!enabled[lane] || done_ready_i[lane] == join_fire);
      end
      assert (offer_ok);
      assert (lanes_close);
      assert (in_ready_i == (most < count_t'(Depth)));
      assert (join_valid_i == all_done);
      assert (!join_valid_i || join_token_i == done_token_i[0]);
    end
  end
`else
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    a_enabled_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid_i[lane] |-> enabled[lane]);

    a_no_stray_token :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take[lane] |-> pending_q[lane] != '0);

    a_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take_own[lane] |-> lane_token_i == tracked_token_q);

    a_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_ready_i[lane] |-> done_valid_i[lane] && enabled[lane]);

    a_release_together :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enabled[lane] |-> done_ready_i[lane] == join_fire);
  end

  a_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_ok);

  a_lanes_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_close);

  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_i == (most < count_t'(Depth)));

  a_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_valid_i == all_done);

  a_join_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      join_valid_i |-> join_token_i == done_token_i[0]);

  // What the proof assumes of the units around the stage
  a_start_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_i |-> empty_o);

  a_refs_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_start_i |-> $stable(num_refs_i));

  a_ctu_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> num_refs_i != '0);

  for (genvar lane = 1; lane < Lanes; lane++) begin : g_agree
    a_lanes_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enabled[lane] && done_valid_i[lane] && done_valid_i[0] |->
        done_token_i[lane] == done_token_i[0]);
  end
`endif

endmodule
