// Address pipeline of the H/V unit
//
// Micro-ops pass an issue register, a clamp stage that limits rows and columns to the picture,
// and an address stage that turns them into ring addresses, rotations and edge counts. The RAMs
// read in the next cycle, and three more stages carry each micro-op to the array.
module tme_hv_addr
  import tme_pkg::*;
  import tme_hv_pkg::*;
#(
    parameter  tme_cfg_t    Cfg     = TmeCfgSmall,
    parameter  type         uop_t   = logic,
    localparam int unsigned ToArray = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         job_start_i,
    input logic         abort_i,
    input coord_t       last_col_i,
    input coord_t       last_row_i,
    input logic   [6:0] last_strip_i,

    input  logic issue_valid_i,
    input  uop_t issue_i,
    output logic busy_o,

    output logic                  addr_valid_o,
    output uop_t                  addr_o,
    output logic                  h_read_o,
    output logic [           7:0] h_row_a_o,
    output logic [           7:0] h_row_b_o,
    output logic [CtuColBits-1:0] h_strip_a_o,
    output logic [CtuColBits-1:0] h_strip_b_o,
    output logic [           6:0] h_rotate_o,
    output logic [           5:0] h_left_o,
    output logic [           5:0] h_right_o,
    output logic [           6:0] h_edge_o,
    output logic                  v_read_o,
    output logic [ WidthBits-2:0] v_col_a_o,
    output logic [ WidthBits-2:0] v_col_b_o,
    output logic [           2:0] v_block_o,
    output logic [           4:0] v_rotate_o,

    output logic arr_valid_o,
    output uop_t arr_o
);

  localparam int unsigned Dim = QuarterSize;

  function automatic coord_t clamp(coord_t value, coord_t high);
    if (value < 0) return '0;
    if (value > high) return high;
    return value;
  endfunction

  // A strip index reaches Side past the last strip of a picture of 128 strips, so it takes 9 bits
  localparam int unsigned StripBits = CtuColBits + 2;

  function automatic logic [CtuColBits-1:0] clamp_strip(logic signed [StripBits-1:0] strip,
                                                        logic [CtuColBits-1:0] last);
    if (strip < 0) return '0;
    if (strip > signed'(StripBits'(last))) return last;
    return strip[CtuColBits-1:0];
  endfunction

  logic issue_valid_q;
  uop_t issue_q;
  logic clamp_valid_q;
  uop_t clamp_q;
  logic addr_valid_q;
  uop_t addr_q;
  logic [ToArray-1:0] late_valid_q;
  uop_t [ToArray-1:0] late_q;

  // Clamp stage results
  coord_t row_a_q;
  coord_t row_b_q;
  logic signed [StripBits-1:0] strip_q;
  logic need_b_q;
  coord_t left_gap_q;
  coord_t right_gap_q;
  logic [WidthBits-2:0] col_a_q;
  logic [WidthBits-2:0] col_b_q;
  coord_t v_row_q;

  // Address stage results
  logic h_read_q;
  logic v_read_q;
  logic [7:0] h_row_a_q;
  logic [7:0] h_row_b_q;
  logic [CtuColBits-1:0] h_strip_a_q;
  logic [CtuColBits-1:0] h_strip_b_q;
  logic [6:0] h_rotate_q;
  logic [5:0] h_left_q;
  logic [5:0] h_right_q;
  logic [6:0] h_edge_q;
  logic [WidthBits-2:0] v_col_a_q;
  logic [WidthBits-2:0] v_col_b_q;
  logic [2:0] v_block_q;
  logic [4:0] v_rotate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      clamp_valid_q <= 1'b0;
      addr_valid_q  <= 1'b0;
      late_valid_q  <= '0;
    end else if (job_start_i || abort_i) begin
      issue_valid_q <= 1'b0;
      clamp_valid_q <= 1'b0;
      addr_valid_q  <= 1'b0;
      late_valid_q  <= '0;
    end else begin
      issue_valid_q <= issue_valid_i;
      clamp_valid_q <= issue_valid_q;
      addr_valid_q  <= clamp_valid_q;
      late_valid_q  <= {late_valid_q[ToArray-2:0], addr_valid_q};
    end
  end

  assign busy_o = issue_valid_q || clamp_valid_q || addr_valid_q || (|late_valid_q);

  // Clamp stage
  coord_t base_row;
  assign base_row = coord_t'({issue_q.ctu_y, 6'd0}) - coord_t'(Cfg.RangeY);

  always_ff @(posedge clk_i) begin
    issue_q <= issue_i;

    clamp_q <= issue_q;
    row_a_q <= clamp(issue_q.y, last_row_i);
    row_b_q <= clamp(issue_q.y_b, last_row_i);
    strip_q <= StripBits'(issue_q.x >>> 6);
    need_b_q <= issue_q.decimate ? issue_q.x[5:0] >= 6'd2 : issue_q.x[5:0] >= 6'd33;
    left_gap_q <= -issue_q.x;
    right_gap_q <= last_col_i - issue_q.x;
    col_a_q <= (WidthBits - 1)'(clamp(issue_q.x, last_col_i));
    col_b_q <= (WidthBits - 1)'(clamp(issue_q.x_b, last_col_i));
    v_row_q <= issue_q.y - base_row;
  end

  // Address stage
  coord_t clamp_base_row;
  logic [CtuColBits-1:0] strip_a;
  coord_t left_count;
  coord_t right_count;

  assign clamp_base_row = coord_t'({clamp_q.ctu_y, 6'd0}) - coord_t'(Cfg.RangeY);
  assign strip_a = clamp_strip(strip_q, last_strip_i);

  always_comb begin
    if (clamp_q.x >= 0) left_count = '0;
    else if (clamp_q.decimate) left_count = (left_gap_q + coord_t'(1)) >>> 1;
    else left_count = left_gap_q;
    if (left_count > coord_t'(Dim)) left_count = coord_t'(Dim);

    if (right_gap_q < 0) right_count = '0;
    else if (clamp_q.decimate) right_count = (right_gap_q >>> 1) + coord_t'(1);
    else right_count = right_gap_q + coord_t'(1);
    if (right_count > coord_t'(Dim)) right_count = coord_t'(Dim);
  end

  always_ff @(posedge clk_i) begin
    addr_q <= clamp_q;
    h_row_a_q <= 8'(row_a_q - clamp_base_row);
    h_row_b_q <= 8'(row_b_q - clamp_base_row);
    v_col_a_q <= col_a_q;
    v_col_b_q <= col_b_q;
    v_block_q <= 3'(v_row_q >>> 5);
    v_rotate_q <= v_row_q[4:0];

    if (clamp_q.kind == UopTrUp || clamp_q.kind == UopTrLeft) begin
      h_strip_a_q <= clamp_q.tr_strip;
      h_strip_b_q <= clamp_q.tr_strip;
      h_rotate_q  <= {1'b0, clamp_q.tr_half, 5'd0};
      h_left_q    <= '0;
      h_right_q   <= 6'(Dim);
      h_edge_q    <= '0;
    end else begin
      h_strip_a_q <= strip_a;
      h_strip_b_q <= need_b_q ? clamp_strip(strip_q + 1'b1, last_strip_i) : strip_a;
      h_rotate_q  <= (strip_q < 0) ? clamp_q.x[6:0] : {1'b0, clamp_q.x[5:0]};
      h_left_q    <= 6'(left_count);
      h_right_q   <= 6'(right_count);
      h_edge_q    <= {strip_a != last_strip_i, last_col_i[5:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_read_q <= 1'b0;
      v_read_q <= 1'b0;
    end else begin
      h_read_q <= clamp_valid_q && !job_start_i && !abort_i &&
          (clamp_q.kind == UopDown || ((clamp_q.kind == UopTrUp || clamp_q.kind == UopTrLeft) &&
                                       clamp_q.tr_in));
      v_read_q <= clamp_valid_q && !job_start_i && !abort_i &&
          (clamp_q.kind == UopRight || clamp_q.kind == UopLeft);
    end
  end

  always_ff @(posedge clk_i) begin
    late_q <= {late_q[ToArray-2:0], addr_q};
  end

  // Outputs
  assign addr_valid_o = addr_valid_q;
  assign addr_o = addr_q;
  assign h_read_o = h_read_q;
  assign h_row_a_o = h_row_a_q;
  assign h_row_b_o = h_row_b_q;
  assign h_strip_a_o = h_strip_a_q;
  assign h_strip_b_o = h_strip_b_q;
  assign h_rotate_o = h_rotate_q;
  assign h_left_o = h_left_q;
  assign h_right_o = h_right_q;
  assign h_edge_o = h_edge_q;
  assign v_read_o = v_read_q;
  assign v_col_a_o = v_col_a_q;
  assign v_col_b_o = v_col_b_q;
  assign v_block_o = v_block_q;
  assign v_rotate_o = v_rotate_q;
  assign arr_valid_o = late_valid_q[ToArray-1];
  assign arr_o = late_q[ToArray-1];

endmodule
