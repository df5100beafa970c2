// PU SADs of one CU from its halves and quarter strips
module tme_sad_pus
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter int unsigned StripBits = 11,
    parameter int unsigned HalfBits = 12,
    parameter int unsigned PuBits = 13
) (
    input logic [PuBits-1:0] whole_i,
    input logic [HalfBits-1:0] top_i,
    input logic [HalfBits-1:0] bottom_i,
    input logic [HalfBits-1:0] left_i,
    input logic [HalfBits-1:0] right_i,
    // Quarter strips, top to bottom and left to right, used with AMP only
    input logic [3:0][StripBits-1:0] rows_i,
    input logic [3:0][StripBits-1:0] cols_i,
    output logic [Cfg.PusPerD-1:0][PuBits-1:0] pus_o
);

  typedef logic [PuBits-1:0] pu_t;

  typedef enum int unsigned {
    Pu2Nx2N       = 0,
    Pu2NxNTop     = 1,
    Pu2NxNBottom  = 2,
    PuNx2NLeft    = 3,
    PuNx2NRight   = 4,
    Pu2NxnUTop    = 5,
    Pu2NxnUBottom = 6,
    Pu2NxnDTop    = 7,
    Pu2NxnDBottom = 8,
    PunLx2NLeft   = 9,
    PunLx2NRight  = 10,
    PunRx2NLeft   = 11,
    PunRx2NRight  = 12
  } position_e;

  // Symmetric shapes
  assign pus_o[Pu2Nx2N] = whole_i;
  assign pus_o[Pu2NxNTop] = pu_t'(top_i);
  assign pus_o[Pu2NxNBottom] = pu_t'(bottom_i);
  assign pus_o[PuNx2NLeft] = pu_t'(left_i);
  assign pus_o[PuNx2NRight] = pu_t'(right_i);

  // Asymmetric shapes, each one strip or a half plus one strip
  if (Cfg.Amp) begin : g_amp
    assign pus_o[Pu2NxnUTop] = pu_t'(rows_i[0]);
    assign pus_o[Pu2NxnUBottom] = pu_t'(rows_i[1]) + pu_t'(bottom_i);
    assign pus_o[Pu2NxnDTop] = pu_t'(top_i) + pu_t'(rows_i[2]);
    assign pus_o[Pu2NxnDBottom] = pu_t'(rows_i[3]);
    assign pus_o[PunLx2NLeft] = pu_t'(cols_i[0]);
    assign pus_o[PunLx2NRight] = pu_t'(cols_i[1]) + pu_t'(right_i);
    assign pus_o[PunRx2NLeft] = pu_t'(left_i) + pu_t'(cols_i[2]);
    assign pus_o[PunRx2NRight] = pu_t'(cols_i[3]);
  end else begin : g_no_amp
    logic unused_strips;
    assign unused_strips = ^{rows_i, cols_i};
  end

endmodule
