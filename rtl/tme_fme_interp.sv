// HEVC luma interpolation of one 8x8 block from its 16x16 patch
module tme_fme_interp
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned Bits = Cfg.SampleBits
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          bit10_i,
    input  logic                                          valid_i,
    input  logic [PatchSide-1:0][PatchSide-1:0][Bits-1:0] patch_i,
    input  logic                                          start_x_i,
    input  logic                                          start_y_i,
    input  logic [          1:0]                          frac_x_i,
    input  logic [          1:0]                          frac_y_i,
    output logic                                          valid_o,
    output logic [BlockSide-1:0][BlockSide-1:0][Bits-1:0] pred_o,

    // 14-bit intermediate samples, a cycle ahead of pred_o
    output logic                                         inter_valid_o,
    output logic [BlockSide*BlockSide-1:0][PredBits-1:0] inter_o
);

  localparam int unsigned Taps = 8;
  localparam int unsigned Halves = 2;

  typedef logic signed [17:0] inter_t;

  // Horizontal pass over every patch row and at the nine positions that a window can start at,
  // in two registered halves of four taps each. The window is picked from the half sums a cycle
  // later, because the select fans out to every sample and left no time for the taps behind it.
  // Phase 0 passes the sample scaled by 64, so the vertical pass needs no special case.
  localparam int unsigned Points = BlockSide + 1;

  logic                                           valid_hh_q;
  logic   [          1:0]                         frac_y_hh_q;
  logic                                           start_x_hh_q;
  logic                                           start_y_hh_q;
  inter_t [PatchSide-1:0][Points-1:0][Halves-1:0] horizontal_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_hh_q <= 1'b0;
    end else begin
      valid_hh_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      frac_y_hh_q  <= frac_y_i;
      start_x_hh_q <= start_x_i;
      start_y_hh_q <= start_y_i;
      for (int row = 0; row < PatchSide; row++) begin
        for (int point = 0; point < Points; point++) begin
          for (int half = 0; half < Halves; half++) begin
            logic signed [Taps-1:0][17:0] samples;
            samples = '0;
            for (int tap = half * Taps / 2; tap < (half + 1) * Taps / 2; tap++) begin
              samples[tap] = 18'(patch_i[row][point+tap]);
            end
            horizontal_half_q[row][point][half] <= inter_t'(luma_filter(frac_x_i, samples));
          end
        end
      end
    end
  end

  // Window pick and half sum
  logic                                   valid_h_q;
  (* keep *)logic   [ BlockSide-1:0][          1:0] frac_y_q;
  inter_t [WindowSide-1:0][BlockSide-1:0] horizontal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_h_q <= 1'b0;
    end else begin
      valid_h_q <= valid_hh_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_hh_q) begin
      for (int row = 0; row < BlockSide; row++) begin
        frac_y_q[row] <= frac_y_hh_q;
      end
      for (int row = 0; row < WindowSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          logic [Halves-1:0][17:0] halves;
          logic signed [23:0] sum;
          case ({
            start_y_hh_q, start_x_hh_q
          })
            2'b00:   halves = horizontal_half_q[row][col];
            2'b01:   halves = horizontal_half_q[row][col+1];
            2'b10:   halves = horizontal_half_q[row+1][col];
            default: halves = horizontal_half_q[row+1][col+1];
          endcase
          sum = 24'($signed(halves[0])) + 24'($signed(halves[1]));
          horizontal_q[row][col] <= inter_t'(bit10_i ? sum >>> 2 : sum);
        end
      end
    end
  end

  // Vertical pass in four registered quarters of two taps each. Four-tap halves missed the clock
  // in the tile build. The horizontal sums lie in [-6138, 22506], so the outer quarters (taps 0-1
  // and 6-7, coefficients up to 4) stay within 18 bits and the inner ones (up to 64) within 22.
  // Every row takes its own kept copy of the vertical phase, so no one register drives all 256
  // quarter filters.
  localparam int unsigned Quarters = 4;

  typedef logic signed [17:0] outer_t;
  typedef logic signed [21:0] inner_t;
  typedef logic signed [23:0] column_t;

  logic                                       valid_vq_q;
  outer_t [BlockSide-1:0][BlockSide-1:0][1:0] outer_q;
  inner_t [BlockSide-1:0][BlockSide-1:0][1:0] inner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_vq_q <= 1'b0;
    end else begin
      valid_vq_q <= valid_h_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_h_q) begin
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          for (int quarter = 0; quarter < Quarters; quarter++) begin
            logic signed [Taps-1:0][17:0] samples;
            samples = '0;
            for (int tap = quarter * 2; tap < quarter * 2 + 2; tap++) begin
              samples[tap] = horizontal_q[row+tap][col];
            end
            case (quarter)
              0: outer_q[row][col][0] <= outer_t'(luma_filter(frac_y_q[row], samples));
              1: inner_q[row][col][0] <= inner_t'(luma_filter(frac_y_q[row], samples));
              2: inner_q[row][col][1] <= inner_t'(luma_filter(frac_y_q[row], samples));
              default: outer_q[row][col][1] <= outer_t'(luma_filter(frac_y_q[row], samples));
            endcase
          end
        end
      end
    end
  end

  // Quarter sum, back to 14-bit precision
  logic                                             valid_v_q;
  logic signed [BlockSide-1:0][BlockSide-1:0][17:0] vertical_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_v_q <= 1'b0;
    end else begin
      valid_v_q <= valid_vq_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_vq_q) begin
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          column_t sum;
          sum = column_t'(outer_q[row][col][0]) + column_t'(inner_q[row][col][0]) +
              column_t'(inner_q[row][col][1]) + column_t'(outer_q[row][col][1]);
          vertical_q[row][col] <= 18'(sum >>> 6);
        end
      end
    end
  end

  assign inter_valid_o = valid_v_q;

  always_comb begin
    for (int row = 0; row < BlockSide; row++) begin
      for (int col = 0; col < BlockSide; col++) begin
        inter_o[row*BlockSide+col] = PredBits'(vertical_q[row][col]);
      end
    end
  end

  // Rounding to sample precision and clip
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_v_q) begin
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          logic signed [17:0] rounded;
          rounded = bit10_i ? ($signed(vertical_q[row][col]) + 18'sd8) >>>
              4 : ($signed(vertical_q[row][col]) + 18'sd32) >>> 6;
          if (rounded < 0) pred_o[row][col] <= '0;
          else if (rounded > 18'((1 << (bit10_i ? 10 : 8)) - 1))
            pred_o[row][col] <= Bits'((1 << (bit10_i ? 10 : 8)) - 1);
          else pred_o[row][col] <= Bits'(rounded);
        end
      end
    end
  end

  a_frac_x :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(frac_x_i))
  else $error("tme_fme_interp: unknown phase");

endmodule
