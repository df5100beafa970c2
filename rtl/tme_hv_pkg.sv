// Coordinates and micro-op kinds of the H/V unit and its stages
package tme_hv_pkg;

  localparam int unsigned CoordBits = 15;

  typedef logic signed [CoordBits-1:0] coord_t;

  typedef enum logic [2:0] {
    UopHold,
    UopDown,
    UopRight,
    UopLeft,
    UopTrUp,
    UopTrLeft
  } uop_kind_e;

endpackage
