// Position sums, costs and the winners of every PU of the two live groups
module tme_fme_track
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter type cycle_tag_t = logic,
    parameter type slot_tag_t = logic,
    localparam int unsigned Slots = Cfg.FmeRate / 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic                  bit10_i,
    input logic                  metric_sad_i,
    input logic [           7:0] range_x_i,
    input logic [           7:0] range_y_i,
    input logic [LambdaBits-1:0] lambda_i,
    input qmv_t [  NumUnits-1:0] mvp_i,

    input logic                         valid_i,
    input cycle_tag_t                   cycle_i,
    input slot_tag_t  [Slots-1:0]       slot_i,
    input slot_tag_t  [Slots-1:0]       next_slot_i,
    input logic       [Slots-1:0][19:0] satd_i,
    input logic       [Slots-1:0][17:0] sad_i,

    output qmv_t       [1:0][GroupPus-1:0] best_mv_o,
    output pu_result_t [1:0][GroupPus-1:0] best_o,
    output logic                           step_done_o,
    output logic                           step_set_o
);

  typedef struct packed {
    logic                visited;
    qmv_t                mv;
    logic [SadBits-1:0]  satd;
    logic [SadBits-1:0]  sad;
    logic [CostBits-1:0] cost;
    logic [QmvBits+1:0]  mvd_sum;
  } best_t;

  // PU of each valid slot result, decoded a cycle ahead from the next results' valids and tags.
  // Otherwise the valid and the PU compare go straight from the slot's last registers into the
  // sums, which missed the clock in the large build.
  logic [Slots-1:0][GroupPus-1:0] slot_pu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_pu_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_pu_q[slot] <= next_slot_i[slot].valid ? GroupPus'(1) << next_slot_i[slot].gp : '0;
      end
    end
  end

  // Sums over the regions of each PU for the current position
  logic       [GroupPus-1:0][27:0] acc_satd_q;
  logic       [GroupPus-1:0][27:0] acc_sad_q;
  logic       [GroupPus-1:0]       acc_seen_q;
  qmv_t       [GroupPus-1:0]       acc_mv_q;

  logic                            pos_valid_q;
  cycle_tag_t                      pos_tag_q;
  qmv_t                            pos_mvp_q;
  logic       [GroupPus-1:0][27:0] pos_satd_q;
  logic       [GroupPus-1:0][27:0] pos_sad_q;
  logic       [GroupPus-1:0]       pos_seen_q;
  qmv_t       [GroupPus-1:0]       pos_mv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_satd_q <= '0;
      acc_sad_q <= '0;
      acc_seen_q <= '0;
      acc_mv_q <= '0;
      pos_valid_q <= 1'b0;
      pos_tag_q <= '0;
      pos_mvp_q <= '0;
      pos_satd_q <= '0;
      pos_sad_q <= '0;
      pos_seen_q <= '0;
      pos_mv_q <= '0;
    end else if (clear_i) begin
      acc_satd_q  <= '0;
      acc_sad_q   <= '0;
      acc_seen_q  <= '0;
      pos_valid_q <= 1'b0;
    end else begin
      pos_valid_q <= valid_i && cycle_i.last_of_pos;
      if (valid_i) begin
        logic [GroupPus-1:0][27:0] satd;
        logic [GroupPus-1:0][27:0] sad;
        logic [GroupPus-1:0] seen;
        qmv_t [GroupPus-1:0] mv;
        satd = acc_satd_q;
        sad  = acc_sad_q;
        seen = acc_seen_q;
        mv   = acc_mv_q;
        for (int slot = 0; slot < Slots; slot++) begin
          for (int gp = 0; gp < GroupPus; gp++) begin
            if (slot_pu_q[slot][gp]) begin
              satd[gp] += 28'(satd_i[slot]);
              sad[gp] += 28'(sad_i[slot]);
              seen[gp] = 1'b1;
              mv[gp]   = slot_i[slot].mv;
            end
          end
        end
        acc_mv_q <= mv;
        if (cycle_i.last_of_pos) begin
          pos_tag_q  <= cycle_i;
          pos_mvp_q  <= mvp_i[cycle_i.unit];
          pos_satd_q <= satd;
          pos_sad_q  <= sad;
          pos_seen_q <= seen;
          pos_mv_q   <= mv;
          acc_satd_q <= '0;
          acc_sad_q  <= '0;
          acc_seen_q <= '0;
        end else begin
          acc_satd_q <= satd;
          acc_sad_q  <= sad;
          acc_seen_q <= seen;
        end
      end
    end
  end

  // MVD lengths, range and depth scaling
  logic                                   rate_valid_q;
  cycle_tag_t                             rate_tag_q;
  logic       [GroupPus-1:0]              rate_ok_q;
  qmv_t       [GroupPus-1:0]              rate_mv_q;
  logic       [GroupPus-1:0][SadBits-1:0] rate_satd_q;
  logic       [GroupPus-1:0][SadBits-1:0] rate_sad_q;
  logic       [GroupPus-1:0][SadBits-1:0] rate_metric_q;
  logic       [GroupPus-1:0][QmvBits+1:0] rate_mvd_q;
  logic       [GroupPus-1:0][        6:0] rate_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_valid_q <= 1'b0;
      rate_tag_q <= '0;
      rate_ok_q <= '0;
      rate_mv_q <= '0;
      rate_satd_q <= '0;
      rate_sad_q <= '0;
      rate_metric_q <= '0;
      rate_mvd_q <= '0;
      rate_bits_q <= '0;
    end else begin
      rate_valid_q <= pos_valid_q && !clear_i;
      if (pos_valid_q) begin
        logic signed [QmvBits:0] low_x;
        logic signed [QmvBits:0] high_x;
        logic signed [QmvBits:0] low_y;
        logic signed [QmvBits:0] high_y;
        qmv_t mvp;
        mvp = pos_mvp_q;
        low_x = -$signed({7'd0, range_x_i, 2'b00});
        high_x = $signed({7'd0, range_x_i, 2'b00}) - 17'sd4;
        low_y = -$signed({7'd0, range_y_i, 2'b00});
        high_y = $signed({7'd0, range_y_i, 2'b00}) - 17'sd4;
        rate_tag_q <= pos_tag_q;
        for (int gp = 0; gp < GroupPus; gp++) begin
          logic [27:0] metric;
          logic signed [QmvBits:0] mvd_x;
          logic signed [QmvBits:0] mvd_y;
          logic signed [QmvBits:0] x;
          logic signed [QmvBits:0] y;
          x = $signed({pos_mv_q[gp].x[QmvBits-1], pos_mv_q[gp].x});
          y = $signed({pos_mv_q[gp].y[QmvBits-1], pos_mv_q[gp].y});
          mvd_x = x - $signed({mvp.x[QmvBits-1], mvp.x});
          mvd_y = y - $signed({mvp.y[QmvBits-1], mvp.y});
          rate_ok_q[gp] <= pos_seen_q[gp] && x >= low_x && x <= high_x && y >= low_y && y <= high_y;
          rate_mv_q[gp] <= pos_mv_q[gp];
          rate_satd_q[gp] <= SadBits'(bit10_i ? pos_satd_q[gp] >> 2 : pos_satd_q[gp]);
          rate_sad_q[gp] <= SadBits'(bit10_i ? pos_sad_q[gp] >> 2 : pos_sad_q[gp]);
          metric = metric_sad_i ? pos_sad_q[gp] : pos_satd_q[gp];
          rate_metric_q[gp] <= SadBits'(bit10_i ? metric >> 2 : metric);
          rate_mvd_q[gp] <= (QmvBits + 2)'(mvd_x < 0 ? -mvd_x : mvd_x) +
              (QmvBits + 2)'(mvd_y < 0 ? -mvd_y : mvd_y);
          rate_bits_q[gp] <= 7'(eg_bits(mvd_x)) + 7'(eg_bits(mvd_y));
        end
      end
    end
  end

  // Costs
  logic                                    cost_valid_q;
  cycle_tag_t                              cost_tag_q;
  logic       [GroupPus-1:0]               cost_ok_q;
  qmv_t       [GroupPus-1:0]               cost_mv_q;
  logic       [GroupPus-1:0][ SadBits-1:0] cost_satd_q;
  logic       [GroupPus-1:0][ SadBits-1:0] cost_sad_q;
  logic       [GroupPus-1:0][ QmvBits+1:0] cost_mvd_q;
  logic       [GroupPus-1:0][CostBits-1:0] cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_valid_q <= 1'b0;
      cost_tag_q <= '0;
      cost_ok_q <= '0;
      cost_mv_q <= '0;
      cost_satd_q <= '0;
      cost_sad_q <= '0;
      cost_mvd_q <= '0;
      cost_q <= '0;
    end else begin
      cost_valid_q <= rate_valid_q && !clear_i;
      if (rate_valid_q) begin
        cost_tag_q  <= rate_tag_q;
        cost_ok_q   <= rate_ok_q;
        cost_mv_q   <= rate_mv_q;
        cost_satd_q <= rate_satd_q;
        cost_sad_q  <= rate_sad_q;
        cost_mvd_q  <= rate_mvd_q;
        for (int gp = 0; gp < GroupPus; gp++) begin
          logic [LambdaBits+6:0] term;
          term = (LambdaBits + 7)'(lambda_i) * (LambdaBits + 7)'(rate_bits_q[gp]) + 23'd8;
          cost_q[gp] <= CostBits'(rate_metric_q[gp]) + CostBits'(term >> 4);
        end
      end
    end
  end

  // Trackers, least (cost, |mvd|, y, x), two sets for the two live groups
  best_t [1:0][GroupPus-1:0] best_q;

  function automatic logic better(logic [CostBits-1:0] cost, logic [QmvBits+1:0] mvd, qmv_t mv,
                                  logic visited, logic [CostBits-1:0] held_cost,
                                  logic [QmvBits+1:0] held_mvd, qmv_t held_mv);
    if (!visited) return 1'b1;
    if (cost != held_cost) return cost < held_cost;
    if (mvd != held_mvd) return mvd < held_mvd;
    if (mv.y != held_mv.y) return mv.y < held_mv.y;
    return mv.x < held_mv.x;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q <= '0;
      step_done_o <= 1'b0;
      step_set_o <= 1'b0;
    end else begin
      step_done_o <= cost_valid_q && cost_tag_q.last_of_step && cost_tag_q.quarter_step && !clear_i;
      if (cost_valid_q) step_set_o <= cost_tag_q.set;
      if (cost_valid_q) begin
        for (int gp = 0; gp < GroupPus; gp++) begin
          best_t held;
          held = best_q[cost_tag_q.set][gp];
          if (cost_tag_q.first_pos) held.visited = 1'b0;
          if (cost_ok_q[gp] && better(
                  cost_q[gp],
                  cost_mvd_q[gp],
                  cost_mv_q[gp],
                  held.visited,
                  held.cost,
                  held.mvd_sum,
                  held.mv
              )) begin
            held.visited = 1'b1;
            held.mv = cost_mv_q[gp];
            held.satd = cost_satd_q[gp];
            held.sad = cost_sad_q[gp];
            held.cost = cost_q[gp];
            held.mvd_sum = cost_mvd_q[gp];
          end
          best_q[cost_tag_q.set][gp] <= held;
        end
      end
    end
  end

  logic unused;
  assign unused = ^{cost_tag_q.active, cost_tag_q.predict, cost_tag_q.last_of_pos, cost_tag_q.unit};

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      for (int gp = 0; gp < GroupPus; gp++) begin
        best_mv_o[set][gp] = best_q[set][gp].mv;
        best_o[set][gp] = '0;
        best_o[set][gp].mv = best_q[set][gp].mv;
        best_o[set][gp].sad = best_q[set][gp].sad;
        best_o[set][gp].satd = best_q[set][gp].satd;
        best_o[set][gp].cost = best_q[set][gp].cost;
        best_o[set][gp].refined = 1'b1;
        best_o[set][gp].satd_valid = 1'b1;
      end
    end
  end

  // Checks
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({clear_i, valid_i}))
  else $error("tme_fme_track: unknown clear or valid");

  // Covers the read of mvp_i, which has five entries behind a three-bit unit
  a_unit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && cycle_i.last_of_pos |-> cycle_i.unit < 3'(NumUnits))
  else $error("tme_fme_track: position of an unknown unit");

  // Only final-pass results come outside a refinement cycle, and they are not summed here
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_check
    a_slot_in_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !valid_i && slot_i[slot].valid |-> cycle_i.predict)
    else $error("tme_fme_track: refinement result of slot %0d outside a cycle", slot);
  end

  a_cycle_not_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !cycle_i.predict)
  else $error("tme_fme_track: final-pass cycle taken as a refinement cycle");

  a_slot_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(slot_i))
  else $error("tme_fme_track: unknown slot tag in a cycle");

  for (genvar slot = 0; slot < Slots; slot++) begin : g_pu_check
    a_slot_pu :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     slot_pu_q[slot] == (slot_i[slot].valid ? GroupPus'(1) << slot_i[slot].gp : '0))
    else $error("tme_fme_track: slot %0d PU decoded ahead differs from its tag", slot);
  end

  a_sums_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pos_valid_q |-> !$isunknown(
      {pos_satd_q, pos_sad_q, pos_seen_q}
  ))
  else $error("tme_fme_track: unknown position sums");

  a_step_done_quarter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done_o |-> $past(
      cost_tag_q.quarter_step && cost_tag_q.last_of_step
  ))
  else $error("tme_fme_track: step done outside the end of a quarter step");

  a_winner_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done_o |-> !$isunknown(
      best_q[step_set_o]
  ))
  else $error("tme_fme_track: unknown winner at the end of a step");

endmodule
