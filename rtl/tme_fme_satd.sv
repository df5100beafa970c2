// SAD and Hadamard SATD of one 8x8 region, or of its masked 4x4 blocks
module tme_fme_satd
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned Bits = Cfg.SampleBits
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          bit10_i,
    input  logic [ ClipBits-1:0]                          clip_i,
    input  logic                                          valid_i,
    input  logic [BlockSide-1:0][BlockSide-1:0][Bits-1:0] src_i,
    input  logic [BlockSide-1:0][BlockSide-1:0][Bits-1:0] pred_i,
    input  logic [          3:0]                          mask_i,
    input  logic                                          quad_i,
    output logic                                          next_valid_o,
    output logic                                          valid_o,
    output logic [         19:0]                          satd_o,
    output logic [         17:0]                          sad_o
);

  localparam int unsigned Stages = 4;

  typedef logic signed [19:0] coef_t;
  typedef coef_t [BlockSide-1:0][BlockSide-1:0] block_t;

  // A coefficient of a 4-point row transform sums 4 residuals of Bits + 1 bits, and one of a 4x4
  // transform sums 16, so they are registered at Bits + 3 and Bits + 5 bits. Synthesis then drops
  // the upper bits of the adder chains in front of them.
  localparam int unsigned RowBits = Bits + 3;
  localparam int unsigned FourBits = Bits + 5;
  typedef logic signed [RowBits-1:0] row_coef_t;
  typedef row_coef_t [BlockSide-1:0][BlockSide-1:0] row_block_t;
  typedef logic signed [FourBits-1:0] four_coef_t;
  typedef four_coef_t [BlockSide-1:0][BlockSide-1:0] four_block_t;

  // Residual clip level, four times the 8-bit level at 10 bits and none at 0. The job's fields
  // hold for the whole job, so the level is registered ahead of its use. Each row of the block
  // gets its own kept copy of the level and its negation, because one register driving all 128
  // compares was the slowest path of the large build.
  (* keep *)logic [BlockSide-1:0][11:0] limit_q;
  (* keep *)logic [BlockSide-1:0][12:0] floor_q;
  (* keep *)logic [BlockSide-1:0]       clipping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      floor_q <= '0;
      clipping_q <= '0;
    end else begin
      for (int row = 0; row < BlockSide; row++) begin
        limit_q[row] <= bit10_i ? {2'b00, clip_i, 2'b00} : {4'd0, clip_i};
        floor_q[row] <= -(bit10_i ? {3'b000, clip_i, 2'b00} : {5'd0, clip_i});
        clipping_q[row] <= clip_i != '0;
      end
    end
  end

  // Differences, masked and clipped, and the 4-point transform of every row of each quarter.
  // The SAD takes the residual before its clip and adds up each row here.
  //
  // The row and column halves of the 4x4 transforms are registered apart, because the whole
  // transform behind the interpolator's output missed the clock in the large build.
  logic                             valid_1_q;
  logic                             quad_1_q;
  row_block_t                       row_q;
  logic       [BlockSide-1:0][12:0] sad_row_1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q <= 1'b0;
    end else begin
      valid_1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      block_t m;
      logic [BlockSide-1:0][12:0] sad;
      sad = '0;
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          logic covered;
          covered = mask_i[2*(row/4)+(col/4)];
          m[row][col] = covered ? coef_t'($signed({1'b0, src_i[row][col]})) -
              coef_t'($signed({1'b0, pred_i[row][col]})) : '0;
          sad[row] += 13'(m[row][col] < 0 ? -m[row][col] : m[row][col]);
          if (clipping_q[row] && m[row][col] > coef_t'(limit_q[row])) begin
            m[row][col] = coef_t'(limit_q[row]);
          end else if (clipping_q[row] && m[row][col] < coef_t'($signed(floor_q[row]))) begin
            m[row][col] = coef_t'($signed(floor_q[row]));
          end
        end
      end
      for (int span = 1; span < 4; span *= 2) begin
        for (int row = 0; row < BlockSide; row++) begin
          for (int col = 0; col < BlockSide; col++) begin
            if ((col & span) == 0) begin
              coef_t a;
              coef_t b;
              a = m[row][col];
              b = m[row][col+span];
              m[row][col] = a + b;
              m[row][col+span] = a - b;
            end
          end
        end
      end
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) row_q[row][col] <= row_coef_t'(m[row][col]);
      end
      quad_1_q <= quad_i;
      sad_row_1_q <= sad;
    end
  end

  // Column transforms. The first two butterfly stages of the 8x8 transform are exactly these
  // 4x4 transforms.
  logic               valid_2_q;
  logic               quad_2_q;
  logic        [15:0] sad_2_q;
  four_block_t        four_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_2_q <= 1'b0;
    end else begin
      valid_2_q <= valid_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_1_q) begin
      block_t m;
      logic [15:0] sad_total;
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) m[row][col] = coef_t'(row_q[row][col]);
      end
      for (int span = 1; span < 4; span *= 2) begin
        for (int row = 0; row < BlockSide; row++) begin
          if ((row & span) == 0) begin
            for (int col = 0; col < BlockSide; col++) begin
              coef_t a;
              coef_t b;
              a = m[row][col];
              b = m[row+span][col];
              m[row][col] = a + b;
              m[row+span][col] = a - b;
            end
          end
        end
      end
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) four_q[row][col] <= four_coef_t'(m[row][col]);
      end
      sad_total = '0;
      for (int row = 0; row < BlockSide; row++) sad_total += 16'(sad_row_1_q[row]);
      quad_2_q <= quad_1_q;
      sad_2_q  <= sad_total;
    end
  end

  // Last 8x8 stage and magnitudes
  logic          valid_3_q;
  logic          quad_3_q;
  logic   [15:0] sad_3_q;
  block_t        four_abs_q;
  block_t        eight_abs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_3_q <= 1'b0;
    end else begin
      valid_3_q <= valid_2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_2_q) begin
      block_t four;
      block_t m;
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) four[row][col] = coef_t'(four_q[row][col]);
      end
      m = four;
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < 4; col++) begin
          coef_t a;
          coef_t b;
          a = m[row][col];
          b = m[row][col+4];
          m[row][col] = a + b;
          m[row][col+4] = a - b;
        end
      end
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          coef_t a;
          coef_t b;
          a = m[row][col];
          b = m[row+4][col];
          m[row][col] = a + b;
          m[row+4][col] = a - b;
        end
      end
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) begin
          four_abs_q[row][col]  <= four[row][col] < 0 ? -four[row][col] : four[row][col];
          eight_abs_q[row][col] <= m[row][col] < 0 ? -m[row][col] : m[row][col];
        end
      end
      quad_3_q <= quad_2_q;
      sad_3_q  <= sad_2_q;
    end
  end

  assign next_valid_o = valid_3_q;

  // Sums, normalized as in HM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_3_q) begin
      logic [23:0] eight;
      logic [23:0] four;
      eight = '0;
      four  = '0;
      for (int quad = 0; quad < 4; quad++) begin
        logic [23:0] sum;
        sum = '0;
        for (int row = 0; row < 4; row++) begin
          for (int col = 0; col < 4; col++) begin
            sum += 24'(four_abs_q[4*(quad/2)+row][4*(quad%2)+col]);
          end
        end
        four += (sum + 24'd1) >> 1;
      end
      for (int row = 0; row < BlockSide; row++) begin
        for (int col = 0; col < BlockSide; col++) eight += 24'(eight_abs_q[row][col]);
      end
      satd_o <= 20'(quad_3_q ? four : (eight + 24'd2) >> 2);
      sad_o  <= 18'(sad_3_q);
    end
  end

  // Checks
  a_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Stages valid_o)
  else $error("tme_fme_satd: result missing %0d cycles after its region", Stages);

endmodule
