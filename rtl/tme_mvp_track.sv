// Candidate costing and per-PU best trackers of one lane
//
// Every candidate brings the raw SAD of each PU of its unit. We scale the SADs, add the rate term
// of the candidate's MVD against the unit's MVP, and keep per PU the least (cost, MVD size, mv.y,
// mv.x). Only the unit of the candidate updates, so one row of compare logic serves all units.
module tme_mvp_track
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      clear_i,
    input  logic                                                      flush_i,
    input  logic      [               LambdaBits-1:0]                 lambda_i,
    input  imv_t      [                 NumUnits-1:0]                 mvp_i,
    input  logic                                                      cand_valid_i,
    input  cand_tag_t                                                 cand_tag_i,
    input  logic      [        Cfg.PusPerQuarter-1:0][RawSadBits-1:0] cand_sad_i,
    output logic                                                      track_valid_o,
    output unit_e                                                     track_unit_o,
    output imv_t      [                 NumUnits-1:0]                 prior_o,
    input  unit_e                                                     read_unit_i,
    input  logic      [$clog2(Cfg.PusPerQuarter)-1:0]                 read_index_i,
    output imv_t                                                      read_mv_o,
    output logic      [               RawSadBits-1:0]                 read_sad_o,
    output logic      [                 CostBits-1:0]                 read_cost_o,
    output logic                                                      busy_o
);

  localparam int unsigned Pus = Cfg.PusPerQuarter;
  localparam int unsigned PusD = Cfg.PusPerD;
  localparam int unsigned Quarters = NumUnits - 1;
  localparam int unsigned MvdBits = ImvBits + 3;
  localparam int unsigned MvdSumBits = MvdBits;
  localparam int unsigned BitsBits = 7;
  localparam int unsigned RateBits = LambdaBits + BitsBits - 4;
  localparam int unsigned TieBits = MvdSumBits + 2 * ImvBits;
  localparam int unsigned Stages = 4;
  localparam int unsigned UnitCodes = 2 ** $bits(unit_e);
  localparam int unsigned ReadRows = 2 ** $clog2(Pus);

  typedef logic signed [MvdBits-1:0] mvd_t;

  typedef struct packed {
    logic [CostBits-1:0]   cost;
    logic [MvdSumBits-1:0] mvd_sum;
    imv_t                  mv;
    logic [RawSadBits-1:0] sad;
  } tracker_t;

  // Ties go to the smaller MVD, then to the smaller signed mv.y and mv.x
  function automatic logic [TieBits-1:0] tie_key(logic [MvdSumBits-1:0] mvd_sum, imv_t mv);
    return {mvd_sum, !mv.y[ImvBits-1], mv.y[ImvBits-2:0], !mv.x[ImvBits-1], mv.x[ImvBits-2:0]};
  endfunction

  function automatic mvd_t mvd_abs(mvd_t value);
    return value[MvdBits-1] ? -value : value;
  endfunction

  // MVD against the unit's predictor
  logic                      mvd_valid_q;
  cand_tag_t                 mvd_tag_q;
  mvd_t                      mvd_x_q;
  mvd_t                      mvd_y_q;
  imv_t                      cand_mvp;
  imv_t      [UnitCodes-1:0] mvp_padded;

  // Unit codes past UnitQ3 read zero rather than past the end of mvp_i
  assign mvp_padded = (UnitCodes * $bits(imv_t))'(mvp_i);
  assign cand_mvp   = mvp_padded[cand_tag_i.unit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mvd_valid_q <= 1'b0;
    else if (flush_i) mvd_valid_q <= 1'b0;
    else mvd_valid_q <= cand_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      mvd_tag_q <= cand_tag_i;
      mvd_x_q   <= (mvd_t'(cand_tag_i.mv.x) <<< 2) - mvd_t'(cand_mvp.x);
      mvd_y_q   <= (mvd_t'(cand_tag_i.mv.y) <<< 2) - mvd_t'(cand_mvp.y);
    end
  end

  // Exp-Golomb lengths and MVD size
  logic                       bits_valid_q;
  cand_tag_t                  bits_tag_q;
  logic      [  BitsBits-1:0] bits_q;
  logic      [MvdSumBits-1:0] bits_mvd_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bits_valid_q <= 1'b0;
    else if (flush_i) bits_valid_q <= 1'b0;
    else bits_valid_q <= mvd_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (mvd_valid_q) begin
      bits_tag_q <= mvd_tag_q;
      bits_q <= BitsBits'(eg_bits(
          (QmvBits + 1)'(mvd_x_q)
      )) + BitsBits'(eg_bits(
          (QmvBits + 1)'(mvd_y_q)
      ));
      bits_mvd_sum_q <= MvdSumBits'(mvd_abs(mvd_x_q) + mvd_abs(mvd_y_q));
    end
  end

  // Rate term, shared by every PU of the candidate
  logic                                rate_valid_q;
  cand_tag_t                           rate_tag_q;
  logic      [           RateBits-1:0] rate_q;
  logic      [         MvdSumBits-1:0] rate_mvd_sum_q;
  logic      [LambdaBits+BitsBits-1:0] product;

  assign product = lambda_i * bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rate_valid_q <= 1'b0;
    else if (flush_i) rate_valid_q <= 1'b0;
    else rate_valid_q <= bits_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (bits_valid_q) begin
      rate_tag_q <= bits_tag_q;
      rate_q <= RateBits'((product + (LambdaBits + BitsBits)'(8)) >> 4);
      rate_mvd_sum_q <= bits_mvd_sum_q;
    end
  end

  // SADs of the candidates in flight, needed only by the cost stage and the trackers
  logic [Pus-1:0][RawSadBits-1:0] rate_sad;
  logic [Pus-1:0][RawSadBits-1:0] cost_sad;

  if (Cfg.SadPasses >= Stages) begin : g_held_sad
    // Candidates come at least SadPasses cycles apart, so the SADs of a candidate are still
    // held when it reaches the trackers and need no copy per stage.
    logic [Pus-1:0][RawSadBits-1:0] sad_q;

    always_ff @(posedge clk_i) begin
      if (cand_valid_i) sad_q <= cand_sad_i;
    end

    assign rate_sad = sad_q;
    assign cost_sad = sad_q;

    a_sad_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     cand_valid_i |-> !(mvd_valid_q || bits_valid_q || rate_valid_q))
    else $error("tme_mvp_track: candidate closer than %0d cycles to the last", Stages);
  end else begin : g_staged_sad
    logic [Stages-1:0][Pus-1:0][RawSadBits-1:0] sad_q;

    always_ff @(posedge clk_i) begin
      if (cand_valid_i) sad_q[0] <= cand_sad_i;
      if (mvd_valid_q) sad_q[1] <= sad_q[0];
      if (bits_valid_q) sad_q[2] <= sad_q[1];
      if (rate_valid_q) sad_q[3] <= sad_q[2];
    end

    assign rate_sad = sad_q[2];
    assign cost_sad = sad_q[3];
  end

  // Cost per PU
  logic                                     cost_valid_q;
  cand_tag_t                                cost_tag_q;
  logic      [       Pus-1:0][CostBits-1:0] cost_q;
  logic      [MvdSumBits-1:0]               cost_mvd_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cost_valid_q <= 1'b0;
    else if (flush_i) cost_valid_q <= 1'b0;
    else cost_valid_q <= rate_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (rate_valid_q) begin
      cost_tag_q <= rate_tag_q;
      cost_mvd_sum_q <= rate_mvd_sum_q;
      for (int k = 0; k < Pus; k++) begin
        cost_q[k] <= ((rate_tag_q.unit == UnitD) ? CostBits'(rate_sad[k]) << 5 :
            CostBits'(rate_sad[k]) << 3) + CostBits'(rate_q);
      end
    end
  end

  // Trackers, one row per PU position with a D entry only where D has that PU
  logic     [         1:0] cost_quarter;
  logic     [         1:0] read_quarter;
  tracker_t [     Pus-1:0] current;
  tracker_t [     Pus-1:0] read_row;
  tracker_t [     Pus-1:0] entry_d;
  tracker_t [Quarters-1:0] entry_first;
  logic     [     Pus-1:0] better;
  tracker_t [     Pus-1:0] update;

  assign cost_quarter = 2'(3'(cost_tag_q.unit) - 3'd1);
  assign read_quarter = 2'(3'(read_unit_i) - 3'd1);

  for (genvar k = 0; k < Pus; k++) begin : g_pu
    tracker_t entry_q[Quarters];

    assign update[k] = '{
            cost: cost_q[k],
            mvd_sum: cost_mvd_sum_q,
            mv: cost_tag_q.mv,
            sad: cost_sad[k]
        };

    if (k < PusD) begin : g_d
      tracker_t entry_d_q;

      always_ff @(posedge clk_i) begin
        if (clear_i) begin
          entry_d_q.cost <= '1;
        end else if (cost_valid_q && cost_tag_q.unit == UnitD && better[k]) begin
          entry_d_q <= update[k];
        end
      end

      assign entry_d[k] = entry_d_q;
    end else begin : g_no_d
      assign entry_d[k] = '1;
    end

    for (genvar q = 0; q < Quarters; q++) begin : g_quarter
      always_ff @(posedge clk_i) begin
        if (clear_i) begin
          entry_q[q].cost <= '1;
        end else if (cost_valid_q && cost_tag_q.unit == unit_e'(q + 1) && better[k]) begin
          entry_q[q] <= update[k];
        end
      end
    end

    if (k == 0) begin : g_first
      for (genvar q = 0; q < Quarters; q++) begin : g_prior
        assign entry_first[q] = entry_q[q];
      end
    end

    assign current[k] = (cost_tag_q.unit == UnitD) ? entry_d[k] : entry_q[cost_quarter];
    assign read_row[k] = (read_unit_i == UnitD) ? entry_d[k] : entry_q[read_quarter];
    assign better[k] = cost_q[k] < current[k].cost || (cost_q[k] == current[k].cost && tie_key(
        cost_mvd_sum_q, cost_tag_q.mv
    ) < tie_key(
        current[k].mvd_sum, current[k].mv
    ));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_o <= 1'b0;
      track_unit_o  <= UnitD;
    end else if (flush_i) begin
      track_valid_o <= 1'b0;
    end else begin
      track_valid_o <= cost_valid_q;
      if (cost_valid_q) track_unit_o <= cost_tag_q.unit;
    end
  end

  // Best of each unit's 2Nx2N PU, and the read port for the result copy
  always_comb begin
    prior_o[UnitD] = entry_d[0].mv;
    for (int q = 0; q < Quarters; q++) prior_o[q+1] = entry_first[q].mv;
  end

  // Indices past the last PU read zero rather than past the end of the row
  tracker_t [ReadRows-1:0] read_padded;

  assign read_padded = (ReadRows * $bits(tracker_t))'(read_row);
  assign read_mv_o   = read_padded[read_index_i].mv;
  assign read_sad_o  = read_padded[read_index_i].sad;
  assign read_cost_o = read_padded[read_index_i].cost;

  // Step and drain flags of the tag are not needed past the SAD tree
  logic unused_tag;
  assign unused_tag = ^{cost_tag_q.step, cost_tag_q.drain};

  assign busy_o = mvd_valid_q || bits_valid_q || rate_valid_q || cost_valid_q;

  // Checks
  a_no_clear_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !busy_o && !cand_valid_i)
  else $error("tme_mvp_track: trackers cleared with a candidate in flight");

  a_known_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_i |-> cand_tag_i.unit inside {UnitD, UnitQ0, UnitQ1, UnitQ2, UnitQ3})
  else $error("tme_mvp_track: candidate of an unknown unit");

  a_cost_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cost_valid_q |-> cost_q[0] != '1)
  else $error("tme_mvp_track: cost reached the empty-tracker value");

endmodule
