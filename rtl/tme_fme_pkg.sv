// Refinement groups, region geometry and filter taps
package tme_fme_pkg;

  import tme_pkg::*;

  localparam int unsigned Groups = 22;
  localparam int unsigned GroupPus = 16;
  localparam int unsigned GroupCus = 16;
  localparam int unsigned MaxRegions = 64;
  localparam int unsigned PatchSide = 16;
  localparam int unsigned WindowSide = 15;
  localparam int unsigned BlockSide = 8;
  localparam int unsigned HalfPositions = 9;
  localparam int unsigned QuarterPositions = 8;

  typedef enum logic [2:0] {
    Kind2N64,
    KindSplit64,
    Kind2N32,
    KindSplit32,
    Kind2N16,
    KindSplit16,
    Kind2N8
  } group_kind_e;

  // quarter 0 to 3 for Q0 to Q3 and 4 for D, sub is 2 level + split
  typedef struct packed {
    logic [2:0] quarter;
    logic [2:0] sub;
  } group_id_t;

  // Integer MVs of a group's CU, and its chosen split
  typedef struct packed {
    logic [2:0] split;
    imv_t       mv1;
    imv_t       mv0;
  } cu_entry_t;

  typedef cu_entry_t [GroupCus-1:0] group_ctx_t;

  // One 8x8 region of a PU, origin relative to the CTU
  typedef struct packed {
    logic       valid;
    logic [3:0] gp;
    logic [3:0] cu;
    logic       pu;
    logic [5:0] x;
    logic [5:0] y;
    logic [3:0] mask;
    logic       quad;
  } region_t;

  typedef struct packed {
    logic [6:0] x;
    logic [6:0] y;
    logic [6:0] w;
    logic [6:0] h;
  } rect_t;

  function automatic group_kind_e group_kind(group_id_t id);
    if (id.quarter == 3'd4) return id.sub[0] ? KindSplit64 : Kind2N64;
    case (id.sub)
      3'd0: return Kind2N32;
      3'd1: return KindSplit32;
      3'd2: return Kind2N16;
      3'd3: return KindSplit16;
      default: return Kind2N8;
    endcase
  endfunction

  function automatic logic is_split(group_kind_e kind);
    return kind inside {KindSplit64, KindSplit32, KindSplit16};
  endfunction

  // Group number to its place
  function automatic group_id_t group_id(logic [4:0] n);
    group_id_t id;
    id = '{quarter: 3'd4, sub: 3'(n[0])};
    for (int g = 2; g < Groups; g++) begin
      if (n == 5'(g)) id = '{quarter: 3'((g - 2) / 5), sub: 3'((g - 2) % 5)};
    end
    return id;
  endfunction

  function automatic logic [1:0] group_buffer(logic [4:0] n);
    logic [1:0] buffer;
    buffer = '0;
    for (int g = 0; g < Groups; g++) begin
      if (n == 5'(g)) buffer = 2'(g % 3);
    end
    return buffer;
  endfunction

  function automatic logic group_final(logic [4:0] n);
    return !is_split(group_kind(group_id(n)));
  endfunction

  function automatic logic [4:0] group_cus(group_kind_e kind);
    case (kind)
      Kind2N16, KindSplit16: return 5'd4;
      Kind2N8: return 5'd16;
      default: return 5'd1;
    endcase
  endfunction

  function automatic logic [4:0] group_pus(group_kind_e kind);
    return is_split(kind) ? 5'(2 * group_cus(kind)) : group_cus(kind);
  endfunction

  function automatic logic [6:0] cu_regions(tme_cfg_t cfg, group_kind_e kind);
    case (kind)
      Kind2N64, KindSplit64: return 7'd64;
      Kind2N32, KindSplit32: return 7'd16;
      Kind2N16: return 7'd4;
      KindSplit16: return cfg.Amp ? 7'd6 : 7'd4;
      default: return 7'd1;
    endcase
  endfunction

  function automatic logic [6:0] group_regions(tme_cfg_t cfg, group_kind_e kind);
    return 7'(cu_regions(cfg, kind) * group_cus(kind));
  endfunction

  function automatic logic [6:0] cu_side(group_kind_e kind);
    case (kind)
      Kind2N64, KindSplit64: return 7'd64;
      Kind2N32, KindSplit32: return 7'd32;
      Kind2N16, KindSplit16: return 7'd16;
      default: return 7'd8;
    endcase
  endfunction

  // PU rectangle of a shape in a CU of side n
  function automatic rect_t pu_rect(logic [6:0] n, logic [3:0] shape);
    rect_t       r;
    logic  [6:0] half;
    logic  [6:0] quarter;
    half = n >> 1;
    quarter = n >> 2;
    r = '{x: 7'd0, y: 7'd0, w: n, h: n};
    case (shape)
      4'd1: r.h = half;
      4'd2: begin
        r.y = half;
        r.h = half;
      end
      4'd3: r.w = half;
      4'd4: begin
        r.x = half;
        r.w = half;
      end
      4'd5: r.h = quarter;
      4'd6: begin
        r.y = quarter;
        r.h = n - quarter;
      end
      4'd7: r.h = n - quarter;
      4'd8: begin
        r.y = n - quarter;
        r.h = quarter;
      end
      4'd9: r.w = quarter;
      4'd10: begin
        r.x = quarter;
        r.w = n - quarter;
      end
      4'd11: r.w = n - quarter;
      4'd12: begin
        r.x = n - quarter;
        r.w = quarter;
      end
      default: ;
    endcase
    return r;
  endfunction

  // CU origin in the CTU
  function automatic logic [11:0] cu_origin(group_id_t id, group_kind_e kind, logic [3:0] cu);
    logic [5:0] x;
    logic [5:0] y;
    x = (id.quarter == 3'd4) ? 6'd0 : {id.quarter[0], 5'd0};
    y = (id.quarter == 3'd4) ? 6'd0 : {id.quarter[1], 5'd0};
    if (kind inside {Kind2N16, KindSplit16}) begin
      x += {1'b0, cu[0], 4'd0};
      y += {1'b0, cu[1], 4'd0};
    end else if (kind == Kind2N8) begin
      x += {1'b0, cu[2], cu[0], 3'd0};
      y += {1'b0, cu[3], cu[1], 3'd0};
    end
    return {y, x};
  endfunction

  function automatic logic [3:0] grid(logic [6:0] side);
    return 4'((side + 7'd7) >> 3);
  endfunction

  // A third of a region number, rounded down, exact below 64 where every region number lies
  function automatic logic [6:0] third(logic [6:0] v);
    return 7'((14'(v) * 14'd43) >> 7);
  endfunction

  // Region r of a group in two halves, each short enough for a cycle: first its CU, PU, place in
  // the PU and the PU's rectangle, then its row and column, origin and 4x4 mask
  typedef struct packed {
    logic       valid;
    logic [3:0] cu;
    logic       pu;
    logic [6:0] index;
    logic [5:0] x;
    logic [5:0] y;
    rect_t      rect;
  } region_part_t;

  function automatic region_part_t region_start(tme_cfg_t cfg, group_id_t id, logic [6:0] r,
                                                group_ctx_t ctx);
    group_kind_e         kind;
    region_part_t        part;
    logic         [ 3:0] cu;
    logic         [ 6:0] index;
    logic         [ 6:0] n;
    rect_t               first;
    logic         [ 6:0] first_regions;
    logic         [11:0] origin;

    kind = group_kind(id);
    n = cu_side(kind);
    part = '0;

    case (kind)
      Kind2N16: begin
        cu = {2'b00, r[3:2]};
        index = {5'd0, r[1:0]};
      end
      KindSplit16: begin
        if (cfg.Amp) begin
          cu = 4'(third(r) >> 1);
          index = r - 7'(6 * cu);
        end else begin
          cu = {2'b00, r[3:2]};
          index = {5'd0, r[1:0]};
        end
      end
      Kind2N8: begin
        cu = r[3:0];
        index = '0;
      end
      default: begin
        cu = '0;
        index = r;
      end
    endcase

    part.cu = cu;
    if (is_split(kind)) begin
      first = pu_rect(n, 4'({ctx[cu].split, 1'b0} + 4'd1));
      part.rect = pu_rect(n, 4'({ctx[cu].split, 1'b0} + 4'd2));
      first_regions = 7'(grid(first.w) * grid(first.h));
      if (index < first_regions) begin
        part.rect = first;
      end else begin
        index -= first_regions;
        part.pu = 1'b1;
      end
    end else begin
      part.rect = pu_rect(n, 4'd0);
    end

    origin = cu_origin(id, kind, cu);
    part.valid = r < group_regions(cfg, kind);
    part.index = index;
    part.x = 6'(origin[5:0] + part.rect.x);
    part.y = 6'(origin[11:6] + part.rect.y);
    return part;
  endfunction

  function automatic region_t region_finish(group_id_t id, region_part_t part);
    region_t       region;
    logic    [3:0] cols;
    logic    [6:0] quotient;
    logic    [3:0] a;
    logic    [6:0] b;

    // Row and column of the region in the PU's grid, whose width is 1, 2, 3, 4, 6 or 8
    cols = grid(part.rect.w);
    case (cols)
      4'd1: quotient = part.index;
      4'd2: quotient = part.index >> 1;
      4'd3: quotient = third(part.index);
      4'd4: quotient = part.index >> 2;
      4'd6: quotient = third(part.index) >> 1;
      default: quotient = part.index >> 3;
    endcase
    b = quotient;
    a = 4'(part.index - 7'(quotient * 7'(cols)));

    region = '0;
    region.cu = part.cu;
    region.pu = part.pu;
    region.valid = part.valid && (b < 7'(grid(part.rect.h)));
    region.gp = is_split(group_kind(id)) ? {part.cu[2:0], part.pu} : part.cu;
    region.x = 6'(part.x + {a, 3'd0});
    region.y = 6'(part.y + {b[2:0], 3'd0});
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < 2; c++) begin
        region.mask[2*d+c] = (7'({a, 3'd0}) + 7'(4 * c) < part.rect.w) &&
            (7'({b[3:0], 3'd0}) + 7'(4 * d) < part.rect.h);
      end
    end
    region.quad = part.rect.w[2] || part.rect.h[2];
    return region;
  endfunction

  // Lane PU index of a group's PU
  function automatic logic [PuIndexBits-1:0] lane_index(
      tme_cfg_t cfg, group_id_t id, logic [3:0] cu, logic pu, logic [2:0] split);
    int unsigned shapes;
    int unsigned base;
    int unsigned index;
    shapes = cfg.Amp ? 13 : 5;
    base   = (id.quarter == 3'd4) ? 0 : cfg.PusPerD + int'(id.quarter) * cfg.PusPerQuarter;
    case (group_kind(
        id
    ))
      Kind2N64, Kind2N32: index = 0;
      KindSplit64, KindSplit32: index = 1 + 2 * int'(split) + int'(pu);
      Kind2N16: index = shapes * (1 + int'(cu[1:0]));
      KindSplit16: index = shapes * (1 + int'(cu[1:0])) + 1 + 2 * int'(split) + int'(pu);
      default: index = 5 * shapes + int'(cu);
    endcase
    return PuIndexBits'(base + index);
  endfunction

  // Region r of a 2Nx2N group in the final pass: its PU, bi-prediction entry and place in the
  // entry's raster of 8x8 blocks
  typedef struct packed {
    logic [3:0]             gp;
    logic [BiEntryBits-1:0] entry;
    logic                   first;
    logic                   last;
  } final_region_t;

  function automatic final_region_t final_region(group_id_t id, logic [6:0] r);
    final_region_t region;
    logic [BiEntryBits-1:0] quarter_entry;
    quarter_entry = BiEntryBits'(1 + 21 * int'(id.quarter[1:0]));
    case (group_kind(
        id
    ))
      Kind2N16: begin
        region.gp = {2'b00, r[3:2]};
        region.entry = quarter_entry + BiEntryBits'(1) + BiEntryBits'(r[3:2]);
        region.first = r[1:0] == 2'd0;
        region.last = r[1:0] == 2'd3;
      end
      Kind2N8: begin
        region.gp = r[3:0];
        region.entry = quarter_entry + BiEntryBits'(5) + BiEntryBits'(r[3:0]);
        region.first = 1'b1;
        region.last = 1'b1;
      end
      Kind2N32: begin
        region.gp = '0;
        region.entry = quarter_entry;
        region.first = r == 7'd0;
        region.last = r == 7'd15;
      end
      default: begin
        region.gp = '0;
        region.entry = '0;
        region.first = r == 7'd0;
        region.last = r == 7'd63;
      end
    endcase
    return region;
  endfunction

  // Offset of a position from the integer MV in quarter samples, before the
  // half-sample winner is added for the quarter step
  function automatic logic [5:0] position_step(logic quarter, logic [3:0] pos);
    logic [3:0] k;
    logic signed [2:0] dx;
    logic signed [2:0] dy;
    k = (quarter && pos >= 4'd4) ? pos + 4'd1 : pos;
    dy = (k < 4'd3) ? -3'sd1 : (k < 4'd6) ? 3'sd0 : 3'sd1;
    dx = (k == 4'd0 || k == 4'd3 || k == 4'd6) ? -3'sd1 : (k == 4'd1 || k == 4'd4 || k == 4'd7) ?
        3'sd0 : 3'sd1;
    if (!quarter) begin
      dx = dx <<< 1;
      dy = dy <<< 1;
    end
    return {dy, dx};
  endfunction

  // HEVC 8-tap luma filter of one phase over eight samples, phase 0 scaled by 64
  function automatic logic signed [23:0] luma_filter(logic [1:0] frac, logic signed [7:0][17:0] s);
    logic signed [23:0] v[8];
    for (int tap = 0; tap < 8; tap++) v[tap] = 24'($signed(s[tap]));
    case (frac)
      2'd1: return -v[0] + 4 * v[1] - 10 * v[2] + 58 * v[3] + 17 * v[4] - 5 * v[5] + v[6];
      2'd2:
      return -v[0] + 4 * v[1] - 11 * v[2] + 40 * v[3] + 40 * v[4] - 11 * v[5] + 4 * v[6] - v[7];
      2'd3: return v[1] - 5 * v[2] + 17 * v[3] + 58 * v[4] - 10 * v[5] + 4 * v[6] - v[7];
      default: return v[3] <<< 6;
    endcase
  endfunction

endpackage
