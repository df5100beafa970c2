// HEVC luma interpolation of one 8x8 block from its 15x15 window
module tme_fme_interp
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned Bits = Cfg.SampleBits
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            bit10_i,
    input  logic                                            valid_i,
    input  logic [WindowSide-1:0][WindowSide-1:0][Bits-1:0] window_i,
    input  logic [           1:0]                           frac_x_i,
    input  logic [           1:0]                           frac_y_i,
    output logic                                            valid_o,
    output logic [ BlockSide-1:0][ BlockSide-1:0][Bits-1:0] pred_o,

    // 14-bit intermediate samples, a cycle ahead of pred_o
    output logic                                         inter_valid_o,
    output logic [BlockSide*BlockSide-1:0][PredBits-1:0] inter_o
);

  localparam int unsigned Taps = 8;
  localparam int unsigned Halves = 2;

  typedef logic signed [17:0] inter_t;

  // Horizontal pass over every window row, in two registered halves of four
  // taps each. Phase 0 passes the sample scaled by 64, so the vertical pass
  // needs no special case.
  logic                                               valid_hh_q;
  logic   [           1:0]                            frac_y_hh_q;
  inter_t [WindowSide-1:0][BlockSide-1:0][Halves-1:0] horizontal_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_hh_q <= 1'b0;
    end else begin
      valid_hh_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      frac_y_hh_q <= frac_y_i;
      for (int row = 0; row < WindowSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          for (int half = 0; half < Halves; half++) begin
            logic signed [Taps-1:0][17:0] samples;
            samples = '0;
            for (int tap = half * Taps / 2; tap < (half + 1) * Taps / 2; tap++) begin
              samples[tap] = 18'(window_i[row][col+tap]);
            end
            horizontal_half_q[row][col][half] <= inter_t'(luma_filter(frac_x_i, samples));
          end
        end
      end
    end
  end

  logic                                   valid_h_q;
  logic   [           1:0]                frac_y_q;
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
      frac_y_q <= frac_y_hh_q;
      for (int row = 0; row < WindowSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          logic signed [23:0] sum;
          sum = 24'(horizontal_half_q[row][col][0]) + 24'(horizontal_half_q[row][col][1]);
          horizontal_q[row][col] <= inter_t'(bit10_i ? sum >>> 2 : sum);
        end
      end
    end
  end

  // Vertical pass in two halves, then back to 14-bit precision
  typedef logic signed [23:0] column_t;

  logic                                               valid_vh_q;
  column_t [BlockSide-1:0][BlockSide-1:0][Halves-1:0] vertical_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_vh_q <= 1'b0;
    end else begin
      valid_vh_q <= valid_h_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_h_q) begin
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          for (int half = 0; half < Halves; half++) begin
            logic signed [Taps-1:0][17:0] samples;
            samples = '0;
            for (int tap = half * Taps / 2; tap < (half + 1) * Taps / 2; tap++) begin
              samples[tap] = horizontal_q[row+tap][col];
            end
            vertical_half_q[row][col][half] <= luma_filter(frac_y_q, samples);
          end
        end
      end
    end
  end

  logic                                             valid_v_q;
  logic signed [BlockSide-1:0][BlockSide-1:0][17:0] vertical_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_v_q <= 1'b0;
    end else begin
      valid_v_q <= valid_vh_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_vh_q) begin
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          column_t sum;
          sum = vertical_half_q[row][col][0] + vertical_half_q[row][col][1];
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
