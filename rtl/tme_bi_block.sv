// Bi-prediction distortion of one 8x8 block
//
// We average the two lanes' intermediate samples into the bi-prediction, take the residual
// against the source, and sum its magnitudes for the SAD while the clamped residual runs through
// the 8x8 Hadamard transform for the SATD. The block has no stall and no valid: every input is
// taken each cycle and its SAD and SATD leave eleven cycles later, so the caller carries the
// valid and the tags beside it.
module tme_bi_block
  import tme_pkg::*;
#(
    localparam int unsigned Samples = 64,
    localparam int unsigned SadBlockBits = 16,
    localparam int unsigned SatdBlockBits = 17
) (
    input  logic                                        clk_i,
    input  logic                                        bit10_i,
    input  logic [              9:0]                    limit_i,
    input  logic [      Samples-1:0][     PredBits-1:0] pred0_i,
    input  logic [      Samples-1:0][     PredBits-1:0] pred1_i,
    input  logic [      Samples-1:0][MaxSampleBits-1:0] src_i,
    output logic [ SadBlockBits-1:0]                    sad_o,
    output logic [SatdBlockBits-1:0]                    satd_o
);

  // Every partial sum of coefficient magnitudes is at most 8 * 8 * 8 * 1023 < 2^19, because the
  // sum over the block is bounded by the L2 norm of the transform, so the SATD tree stays at 19
  // bits instead of growing a bit per level. The full sum is even, since all 64 coefficients
  // have the parity of the block's residual sum, so its last stage keeps only the half.
  localparam int unsigned MagBits = 19;

  typedef logic signed [17:0] sum_t;
  typedef logic signed [10:0] residual_t;
  typedef logic signed [12:0] row2_t;
  typedef logic signed [14:0] col1_t;
  typedef logic signed [16:0] coef_t;

  // Average of the two predictions, before the shift
  sum_t [Samples-1:0] sum_q;
  logic [Samples-1:0][MaxSampleBits-1:0] src_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Samples; k++) begin
      sum_q[k] <= sum_t'($signed(
          pred0_i[k]
      )) + sum_t'($signed(
          pred1_i[k]
      )) + (bit10_i ? sum_t'(16) : sum_t'(64));
      src_q[k] <= src_i[k];
    end
  end

  // Shift, clip to the sample range and residual
  residual_t [Samples-1:0] residual_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Samples; k++) begin
      sum_t shifted;
      logic [MaxSampleBits-1:0] predicted;
      shifted = bit10_i ? (sum_q[k] >>> 5) : (sum_q[k] >>> 7);
      if (shifted < 0) predicted = '0;
      else if (bit10_i && shifted > sum_t'(1023)) predicted = 10'd1023;
      else if (!bit10_i && shifted > sum_t'(255)) predicted = 10'd255;
      else predicted = shifted[MaxSampleBits-1:0];
      residual_q[k] <= residual_t'({1'b0, src_q[k]}) - residual_t'({1'b0, predicted});
    end
  end

  // Magnitude for the SAD, clamp for the SATD
  logic [Samples-1:0][9:0] magnitude_q;
  residual_t [Samples-1:0] clamped_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Samples; k++) begin
      residual_t r;
      residual_t limit;
      r = residual_q[k];
      limit = residual_t'({1'b0, limit_i});
      magnitude_q[k] <= 10'(r < 0 ? -r : r);
      if (limit_i != '0 && r > limit) clamped_q[k] <= limit;
      else if (limit_i != '0 && r < -limit) clamped_q[k] <= -limit;
      else clamped_q[k] <= r;
    end
  end

  // SAD tree, two levels a cycle
  logic [15:0][11:0] sad16_q;
  logic [3:0][13:0] sad4_q;
  logic [SadBlockBits-1:0] sad1_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 16; k++) begin
      sad16_q[k] <= 12'(magnitude_q[4*k]) + 12'(magnitude_q[4*k+1]) + 12'(magnitude_q[4*k+2]) +
          12'(magnitude_q[4*k+3]);
    end
    for (int k = 0; k < 4; k++) begin
      sad4_q[k] <= 14'(sad16_q[4*k]) + 14'(sad16_q[4*k+1]) + 14'(sad16_q[4*k+2]) +
          14'(sad16_q[4*k+3]);
    end
    sad1_q <= 16'(sad4_q[0]) + 16'(sad4_q[1]) + 16'(sad4_q[2]) + 16'(sad4_q[3]);
  end

  // Row butterflies at spans 1 and 2
  row2_t [Samples-1:0] row2_q;

  always_ff @(posedge clk_i) begin
    for (int y = 0; y < 8; y++) begin
      logic signed [11:0] span1[8];
      for (int x = 0; x < 8; x += 2) begin
        span1[x]   = 12'(clamped_q[8*y+x]) + 12'(clamped_q[8*y+x+1]);
        span1[x+1] = 12'(clamped_q[8*y+x]) - 12'(clamped_q[8*y+x+1]);
      end
      for (int x = 0; x < 8; x++) begin
        if ((x & 2) == 0) row2_q[8*y+x] <= 13'(span1[x]) + 13'(span1[x+2]);
        else row2_q[8*y+x] <= 13'(span1[x-2]) - 13'(span1[x]);
      end
    end
  end

  // Row butterflies at span 4, column butterflies at span 1
  col1_t [Samples-1:0] col1_q;

  always_ff @(posedge clk_i) begin
    logic signed [13:0] row3[Samples];
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 4; x++) begin
        row3[8*y+x]   = 14'(row2_q[8*y+x]) + 14'(row2_q[8*y+x+4]);
        row3[8*y+x+4] = 14'(row2_q[8*y+x]) - 14'(row2_q[8*y+x+4]);
      end
    end
    for (int y = 0; y < 8; y += 2) begin
      for (int x = 0; x < 8; x++) begin
        col1_q[8*y+x]   <= 15'(row3[8*y+x]) + 15'(row3[8*y+x+8]);
        col1_q[8*y+x+8] <= 15'(row3[8*y+x]) - 15'(row3[8*y+x+8]);
      end
    end
  end

  // Column butterflies at spans 2 and 4
  coef_t [Samples-1:0] coef_q;

  always_ff @(posedge clk_i) begin
    logic signed [15:0] col2[Samples];
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        if ((y & 2) == 0) col2[8*y+x] = 16'(col1_q[8*y+x]) + 16'(col1_q[8*y+x+16]);
        else col2[8*y+x] = 16'(col1_q[8*y+x-16]) - 16'(col1_q[8*y+x]);
      end
    end
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 8; x++) begin
        coef_q[8*y+x] <= 17'(col2[8*y+x]) + 17'(col2[8*y+x+32]);
        coef_q[8*y+x+32] <= 17'(col2[8*y+x]) - 17'(col2[8*y+x+32]);
      end
    end
  end

  // Coefficient magnitudes, SAD held alongside
  logic [Samples-1:0][15:0] coef_mag_q;
  logic [SadBlockBits-1:0] sad_7_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Samples; k++) begin
      coef_mag_q[k] <= 16'(coef_q[k] < 0 ? -coef_q[k] : coef_q[k]);
    end
    sad_7_q <= sad1_q;
  end

  // SATD tree, two levels a cycle
  logic [15:0][17:0] mag16_q;
  logic [3:0][MagBits-1:0] mag4_q;
  logic [MagBits-2:0] half_q;
  logic [SadBlockBits-1:0] sad_8_q;
  logic [SadBlockBits-1:0] sad_9_q;
  logic [SadBlockBits-1:0] sad_10_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 16; k++) begin
      mag16_q[k] <= 18'(coef_mag_q[4*k]) + 18'(coef_mag_q[4*k+1]) + 18'(coef_mag_q[4*k+2]) +
          18'(coef_mag_q[4*k+3]);
    end
    for (int k = 0; k < 4; k++) begin
      mag4_q[k] <= MagBits'(mag16_q[4*k]) + MagBits'(mag16_q[4*k+1]) +
          MagBits'(mag16_q[4*k+2]) + MagBits'(mag16_q[4*k+3]);
    end
    half_q   <= (MagBits - 1)'((mag4_q[0] + mag4_q[1] + mag4_q[2] + mag4_q[3]) >> 1);
    sad_8_q  <= sad_7_q;
    sad_9_q  <= sad_8_q;
    sad_10_q <= sad_9_q;
  end

  // HM normalization of an 8x8 block, (sum + 2) >> 2 on the halved sum
  always_ff @(posedge clk_i) begin
    satd_o <= SatdBlockBits'((half_q + 1'b1) >> 1);
    sad_o  <= sad_10_q;
  end

  // Checks
  //
  // The block has no reset and no valid, and its registers may start at any value. Each check
  // therefore follows a stage's values down the pipeline, which moves every cycle, and judges
  // what they become.
  localparam int unsigned FullBits = MagBits + 2;
  localparam int unsigned SatdStages = 6;
  localparam int unsigned OutStages = 8;
  localparam coef_t CoefLimit = coef_t'(Samples * 1023);

  function automatic logic residuals_bounded(residual_t [Samples-1:0] values);
    for (int k = 0; k < Samples; k++) begin
      if ($isunknown(values[k]) || values[k] < -residual_t'(1023)) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [FullBits-1:0] full_sum;
  logic [SadBlockBits-1:0] magnitude_sum;

  assign full_sum = FullBits'(mag4_q[0]) + FullBits'(mag4_q[1]) + FullBits'(mag4_q[2]) +
      FullBits'(mag4_q[3]);

  always_comb begin
    magnitude_sum = '0;
    for (int k = 0; k < Samples; k++) magnitude_sum += SadBlockBits'(magnitude_q[k]);
  end

  for (genvar k = 0; k < Samples; k++) begin : g_sample_check
    a_clamp_in_limit :
    assert property (@(posedge clk_i) !$isunknown(
        {limit_i, residual_q[k]}
    ) && limit_i != '0 |=> clamped_q[k] <= residual_t'({1'b0, $past(
        limit_i
    )}) && clamped_q[k] >= -residual_t'({1'b0, $past(
        limit_i
    )}))
    else $error("tme_bi_block: residual %0d past the clip", k);

    a_coef_fits :
    assert property (@(posedge clk_i) residuals_bounded(
        clamped_q
    ) |-> ##3 coef_q[k] >= -CoefLimit && coef_q[k] <= CoefLimit)
    else $error("tme_bi_block: coefficient %0d past 64 samples of 1023", k);
  end

  for (genvar k = 0; k < 4; k++) begin : g_partial_check
    a_partial_fits :
    assert property (@(posedge clk_i) residuals_bounded(
        clamped_q
    ) |-> ##(SatdStages-1) FullBits'(mag16_q[4*k]) + FullBits'(mag16_q[4*k+1]) +
        FullBits'(mag16_q[4*k+2]) + FullBits'(mag16_q[4*k+3]) < FullBits'(1 << MagBits))
    else $error("tme_bi_block: partial SATD sum %0d past %0d bits", k, MagBits);
  end

  a_sum_fits :
  assert property (@(posedge clk_i) residuals_bounded(
      clamped_q
  ) |-> ##SatdStages full_sum < FullBits'(1 << MagBits))
  else $error("tme_bi_block: SATD sum past %0d bits", MagBits);

  a_sum_even :
  assert property (@(posedge clk_i) residuals_bounded(clamped_q) |-> ##SatdStages !full_sum[0])
  else $error("tme_bi_block: odd SATD sum, so the halving drops a bit");

  a_sad_aligned :
  assert property (@(posedge clk_i) !$isunknown(
      magnitude_q
  ) |-> ##OutStages sad_o == $past(
      magnitude_sum, OutStages
  ))
  else $error("tme_bi_block: block SAD out of step with its SATD");

endmodule
