// Absolute-difference array and 4x4 sub-SAD tree of one lane. The array sums
// |src - ref| along the four-sample rows of every 4x4 block, and the next stage
// adds the rows into an 8x8 grid of sub-SADs, which the small build fills one
// 16x16 quadrant per pass. Once the grid is complete, we form the 8x8 sums, then
// the halves and strips of the 16x16 and 32x32 CUs, and finally every PU of the
// unit, one adder stage per register.
module tme_sad
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,

    // Samples are [row][column]. The passes of one candidate come on
    // consecutive cycles, in z-order, with the same tag. A candidate may stop
    // after any pass (an abort does), and then gives no result.
    input logic                                                      sad_valid_i,
    input logic      [           1:0]                                sad_pass_i,
    input cand_tag_t                                                 sad_tag_i,
    input logic      [Cfg.SadDim-1:0][Cfg.SadDim-1:0][TruncBits-1:0] sad_ref_i,
    input logic      [Cfg.SadDim-1:0][Cfg.SadDim-1:0][TruncBits-1:0] sad_src_i,

    // Exactly Latency (5) cycles after the last pass, in PU order
    output logic                                              pu_valid_o,
    output cand_tag_t                                         pu_tag_o,
    output logic      [Cfg.PusPerQuarter-1:0][RawSadBits-1:0] pu_sad_o
);

  localparam int unsigned Latency = 5;

  // Geometry in 4x4 blocks
  localparam int unsigned GridDim = QuarterSize / 4;
  localparam int unsigned PassDim = Cfg.SadDim / 4;
  localparam logic [1:0] LastPass = 2'(Cfg.SadPasses - 1);
  localparam int unsigned CuPus = Cfg.PusPerD;
  localparam int unsigned Cu16Base = CuPus;
  localparam int unsigned Cu8Base = 5 * CuPus;

  // Widths from the largest SAD of each area
  localparam int unsigned MaxDiff = 2 ** TruncBits - 1;
  localparam int unsigned RowBits = $clog2(4 * MaxDiff + 1);
  localparam int unsigned SubBits = $clog2(16 * MaxDiff + 1);
  localparam int unsigned Sum8Bits = $clog2(64 * MaxDiff + 1);
  localparam int unsigned Half16Bits = $clog2(128 * MaxDiff + 1);
  localparam int unsigned Sum16Bits = $clog2(256 * MaxDiff + 1);
  localparam int unsigned Half32Bits = $clog2(512 * MaxDiff + 1);
  localparam int unsigned Sum32Bits = $clog2(1024 * MaxDiff + 1);

  typedef logic [TruncBits-1:0] sample_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [SubBits-1:0] sub_t;
  typedef logic [Sum8Bits-1:0] sum8_t;
  typedef logic [Half16Bits-1:0] half16_t;
  typedef logic [Sum16Bits-1:0] sum16_t;
  typedef logic [Half32Bits-1:0] half32_t;
  typedef logic [Sum32Bits-1:0] sum32_t;

  logic grid_done;
  logic [Latency:1] valid_q;
  cand_tag_t [Latency:1] tag_q;

  sample_t [Cfg.SadDim-1:0][Cfg.SadDim-1:0] abs_diff;
  row_t [Cfg.SadDim-1:0][PassDim-1:0] row_sad;
  logic row_valid_q;
  logic [1:0] row_pass_q;
  row_t [Cfg.SadDim-1:0][PassDim-1:0] row_sad_q;
  sub_t [PassDim-1:0][PassDim-1:0] block_sad;
  sub_t [GridDim-1:0][GridDim-1:0] sub_q;

  sum8_t [3:0][3:0] sum8_q;
  sum8_t [3:0][3:0] sum8_d_q;
  sum8_t [3:0][3:0] sum8_dd_q;

  sum16_t [3:0] whole16;
  sum16_t [3:0][CuPus-1:0] pu16;
  sum16_t [3:0][CuPus-1:0] pu16_q;

  sum16_t [3:0] rows32_q;
  sum16_t [3:0] cols32_q;
  half32_t top32;
  half32_t bottom32;
  half32_t left32;
  half32_t right32;
  sum32_t whole32;
  sum32_t [CuPus-1:0] pu32;
  sum32_t [CuPus-1:0] pu32_q;

  // Valid and tag pipeline
  assign grid_done = sad_valid_i && sad_pass_i == LastPass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], grid_done};
    end
  end

  always_ff @(posedge clk_i) begin
    if (grid_done) begin
      tag_q[1] <= sad_tag_i;
    end
    for (int stage = 2; stage <= Latency; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Stage 1: absolute differences and row sums
  always_comb begin
    for (int y = 0; y < Cfg.SadDim; y++) begin
      for (int x = 0; x < Cfg.SadDim; x++) begin
        abs_diff[y][x] = sad_src_i[y][x] > sad_ref_i[y][x] ?
            sad_src_i[y][x] - sad_ref_i[y][x] : sad_ref_i[y][x] - sad_src_i[y][x];
      end
    end
  end

  always_comb begin
    for (int y = 0; y < Cfg.SadDim; y++) begin
      for (int bx = 0; bx < PassDim; bx++) begin
        row_sad[y][bx] = (row_t'(abs_diff[y][4*bx]) + row_t'(abs_diff[y][4*bx+1])) +
            (row_t'(abs_diff[y][4*bx+2]) + row_t'(abs_diff[y][4*bx+3]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= sad_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sad_valid_i) begin
      row_pass_q <= sad_pass_i;
      row_sad_q  <= row_sad;
    end
  end

  // Stage 2: 4x4 sums, each pass writing its own quadrant of the grid
  always_comb begin
    for (int by = 0; by < PassDim; by++) begin
      for (int bx = 0; bx < PassDim; bx++) begin
        block_sad[by][bx] = (sub_t'(row_sad_q[4*by][bx]) + sub_t'(row_sad_q[4*by+1][bx])) +
            (sub_t'(row_sad_q[4*by+2][bx]) + sub_t'(row_sad_q[4*by+3][bx]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pass = 0; pass < Cfg.SadPasses; pass++) begin
      if (row_valid_q && row_pass_q == 2'(pass)) begin
        for (int by = 0; by < PassDim; by++) begin
          for (int bx = 0; bx < PassDim; bx++) begin
            sub_q[PassDim*(pass>>1)+by][PassDim*(pass&1)+bx] <= block_sad[by][bx];
          end
        end
      end
    end
  end

  // Stage 3: 8x8 sums
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          sum8_q[y][x] <= (sum8_t'(sub_q[2*y][2*x]) + sum8_t'(sub_q[2*y][2*x+1])) +
              (sum8_t'(sub_q[2*y+1][2*x]) + sum8_t'(sub_q[2*y+1][2*x+1]));
        end
      end
    end
    if (valid_q[3]) begin
      sum8_d_q <= sum8_q;
    end
    if (valid_q[4]) begin
      sum8_dd_q <= sum8_d_q;
    end
  end

  // 16x16 CUs in z-order
  for (genvar cu = 0; cu < 4; cu++) begin : g_cu16
    localparam int unsigned Row8 = 2 * (cu >> 1);
    localparam int unsigned Col8 = 2 * (cu & 1);
    localparam int unsigned Row4 = 2 * Row8;
    localparam int unsigned Col4 = 2 * Col8;

    half16_t top_q;
    half16_t bottom_q;
    half16_t left_q;
    half16_t right_q;
    sum16_t whole_q;
    sum8_t [3:0] rows_d_q;
    sum8_t [3:0] cols_d_q;

    // Stage 3 and 4: quarter strips for AMP
    if (Cfg.Amp) begin : g_strips
      sum8_t [3:0] rows_q;
      sum8_t [3:0] cols_q;

      always_ff @(posedge clk_i) begin
        if (valid_q[2]) begin
          for (int k = 0; k < 4; k++) begin
            rows_q[k] <= (sum8_t'(sub_q[Row4+k][Col4]) + sum8_t'(sub_q[Row4+k][Col4+1])) +
                (sum8_t'(sub_q[Row4+k][Col4+2]) + sum8_t'(sub_q[Row4+k][Col4+3]));
            cols_q[k] <= (sum8_t'(sub_q[Row4][Col4+k]) + sum8_t'(sub_q[Row4+1][Col4+k])) +
                (sum8_t'(sub_q[Row4+2][Col4+k]) + sum8_t'(sub_q[Row4+3][Col4+k]));
          end
        end
        if (valid_q[3]) begin
          rows_d_q <= rows_q;
          cols_d_q <= cols_q;
        end
      end
    end else begin : g_no_strips
      assign rows_d_q = '0;
      assign cols_d_q = '0;
    end

    // Stage 4: halves and whole
    always_ff @(posedge clk_i) begin
      if (valid_q[3]) begin
        top_q <= half16_t'(sum8_q[Row8][Col8]) + half16_t'(sum8_q[Row8][Col8+1]);
        bottom_q <= half16_t'(sum8_q[Row8+1][Col8]) + half16_t'(sum8_q[Row8+1][Col8+1]);
        left_q <= half16_t'(sum8_q[Row8][Col8]) + half16_t'(sum8_q[Row8+1][Col8]);
        right_q <= half16_t'(sum8_q[Row8][Col8+1]) + half16_t'(sum8_q[Row8+1][Col8+1]);
        whole_q <= (sum16_t'(sum8_q[Row8][Col8]) + sum16_t'(sum8_q[Row8][Col8+1])) +
            (sum16_t'(sum8_q[Row8+1][Col8]) + sum16_t'(sum8_q[Row8+1][Col8+1]));
      end
    end

    // Stage 5: PUs
    tme_sad_pus #(
        .Cfg      (Cfg),
        .StripBits(Sum8Bits),
        .HalfBits (Half16Bits),
        .PuBits   (Sum16Bits)
    ) u_pus (
        .whole_i (whole_q),
        .top_i   (top_q),
        .bottom_i(bottom_q),
        .left_i  (left_q),
        .right_i (right_q),
        .rows_i  (rows_d_q),
        .cols_i  (cols_d_q),
        .pus_o   (pu16[cu])
    );

    assign whole16[cu] = whole_q;
  end

  // Stage 4: quarter strips of the 32x32 CU for AMP
  if (Cfg.Amp) begin : g_strips32
    always_ff @(posedge clk_i) begin
      if (valid_q[3]) begin
        for (int k = 0; k < 4; k++) begin
          rows32_q[k] <= (sum16_t'(sum8_q[k][0]) + sum16_t'(sum8_q[k][1])) +
              (sum16_t'(sum8_q[k][2]) + sum16_t'(sum8_q[k][3]));
          cols32_q[k] <= (sum16_t'(sum8_q[0][k]) + sum16_t'(sum8_q[1][k])) +
              (sum16_t'(sum8_q[2][k]) + sum16_t'(sum8_q[3][k]));
        end
      end
    end
  end else begin : g_no_strips32
    assign rows32_q = '0;
    assign cols32_q = '0;
  end

  // Stage 5: PUs of the 32x32 CU
  assign top32 = half32_t'(whole16[0]) + half32_t'(whole16[1]);
  assign bottom32 = half32_t'(whole16[2]) + half32_t'(whole16[3]);
  assign left32 = half32_t'(whole16[0]) + half32_t'(whole16[2]);
  assign right32 = half32_t'(whole16[1]) + half32_t'(whole16[3]);
  assign whole32 = (sum32_t'(whole16[0]) + sum32_t'(whole16[1])) +
      (sum32_t'(whole16[2]) + sum32_t'(whole16[3]));

  tme_sad_pus #(
      .Cfg      (Cfg),
      .StripBits(Sum16Bits),
      .HalfBits (Half32Bits),
      .PuBits   (Sum32Bits)
  ) u_pus32 (
      .whole_i (whole32),
      .top_i   (top32),
      .bottom_i(bottom32),
      .left_i  (left32),
      .right_i (right32),
      .rows_i  (rows32_q),
      .cols_i  (cols32_q),
      .pus_o   (pu32)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      pu16_q <= pu16;
      pu32_q <= pu32;
    end
  end

  // Outputs in PU order
  assign pu_valid_o = valid_q[Latency];
  assign pu_tag_o   = tag_q[Latency];

  for (genvar pos = 0; pos < CuPus; pos++) begin : g_out32
    assign pu_sad_o[pos] = RawSadBits'(pu32_q[pos]);
  end

  for (genvar cu = 0; cu < 4; cu++) begin : g_out16
    for (genvar pos = 0; pos < CuPus; pos++) begin : g_pos
      assign pu_sad_o[Cu16Base+CuPus*cu+pos] = RawSadBits'(pu16_q[cu][pos]);
    end
  end

  for (genvar cu = 0; cu < 16; cu++) begin : g_out8
    localparam int unsigned Row8 = ((cu >> 1) & 1) + 2 * (cu >> 3);
    localparam int unsigned Col8 = (cu & 1) + 2 * ((cu >> 2) & 1);
    assign pu_sad_o[Cu8Base+cu] = RawSadBits'(sum8_dd_q[Row8][Col8]);
  end

  // Configuration checks
  if (Cfg.PusPerQuarter != 5 * CuPus + 16 || CuPus != (Cfg.Amp ? 13 : 5)) begin : g_bad_pus
    $error("tme_sad: PU counts do not match the configuration");
  end
  if (Cfg.SadPasses * Cfg.SadDim * Cfg.SadDim != QuarterSize * QuarterSize) begin : g_bad_passes
    $error("tme_sad: SadPasses does not cover a 32x32 block");
  end
  if (Sum32Bits > RawSadBits) begin : g_bad_width
    $error("tme_sad: RawSadBits is too narrow");
  end

  // Assertions
  // verilog_format: off
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sad_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) sad_valid_i |-> !$isunknown(sad_pass_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grid_done |-> ##Latency pu_valid_o && pu_tag_o == $past(sad_tag_i, Latency));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grid_done |-> ##Latency !pu_valid_o);

  // Each pass after the first follows its predecessor with the same tag
  for (genvar pass = 1; pass < Cfg.SadPasses; pass++) begin : g_pass_order
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sad_valid_i && sad_pass_i == pass |->
        $past(sad_valid_i && sad_pass_i == pass - 1) && sad_tag_i == $past(sad_tag_i));
  end

  if (Cfg.SadPasses == 1) begin : g_one_pass
    assert property (@(posedge clk_i) disable iff (!rst_ni) sad_valid_i |-> sad_pass_i == 0);
  end
  // verilog_format: on

endmodule
